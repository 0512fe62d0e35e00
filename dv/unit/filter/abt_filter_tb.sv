// Decode followed by filter, with flat ports for the unit testbench
module abt_filter_tb
  import abt_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         in_valid,
    output logic                         in_ready,
    input  logic [$bits(pass_raw_t)-1:0] in_data,
    output logic                         out_valid,
    input  logic                         out_ready,
    output logic [  $bits(result_t)-1:0] out_data,
    input  logic                         border_valid,
    input  logic [      DSC_ENTRY_W-1:0] border_entry,
    input  logic [                 63:0] border_color,
    output logic                         unpin_valid,
    output logic [      DSC_ENTRY_W-1:0] unpin_desc_entry,
    output logic [      DSC_ENTRY_W-1:0] unpin_samp_entry,
    output logic                         border_error_valid,
    output logic                         border_error_record,
    output logic [      DSC_ENTRY_W-1:0] border_error_desc_entry,
    output logic [      DSC_ENTRY_W-1:0] border_error_samp_entry,
    output logic [ $bits(quad_id_t)-1:0] border_error_id
);
  abt_stream_if #(
      .payload_t(pass_raw_t)
  ) raw (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(pass_texel_t)
  ) texel (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(result_t)
  ) result (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_dsc_side_if side (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign raw.valid = in_valid;
  assign raw.data = in_data;
  assign in_ready = raw.ready;
  assign out_valid = result.valid;
  assign out_data = result.data;
  assign result.ready = out_ready;
  assign side.border_valid = border_valid;
  assign side.border_entry = border_entry;
  assign side.border_color = border_color;
  assign unpin_valid = side.unpin_valid;
  assign unpin_desc_entry = side.unpin_desc_entry;
  assign unpin_samp_entry = side.unpin_samp_entry;
  assign border_error_valid = side.border_error_valid;
  assign border_error_record = side.border_error_record;
  assign border_error_desc_entry = side.border_error_desc_entry;
  assign border_error_samp_entry = side.border_error_samp_entry;
  assign border_error_id = side.border_error_id;

  abt_decode u_decode (
      .clk(clk),
      .rst_n(rst_n),
      .pass_in(raw),
      .pass_out(texel)
  );

  abt_filter u_filter (
      .clk(clk),
      .rst_n(rst_n),
      .pass_in(texel),
      .result_out(result),
      .side(side)
  );
endmodule
