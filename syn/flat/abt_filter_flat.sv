// Flat-port shell of abt_filter for synthesis on its own
module abt_filter_flat
  import abt_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          pass_in_valid,
    input  pass_texel_t                   pass_in_data,
    output logic                          pass_in_ready,
    output logic                          result_out_valid,
    output result_t                       result_out_data,
    input  logic                          result_out_ready,
    input  logic                          border_valid,
    input  logic        [DSC_ENTRY_W-1:0] border_entry,
    input  logic        [           63:0] border_color,
    output logic                          unpin_valid,
    output logic        [DSC_ENTRY_W-1:0] unpin_desc_entry,
    output logic        [DSC_ENTRY_W-1:0] unpin_samp_entry,
    output logic                          border_error_valid,
    output logic                          border_error_record,
    output logic        [DSC_ENTRY_W-1:0] border_error_desc_entry,
    output logic        [DSC_ENTRY_W-1:0] border_error_samp_entry,
    output quad_id_t                      border_error_id
);
  abt_stream_if #(
      .payload_t(pass_texel_t)
  ) pass_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(result_t)
  ) result_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_dsc_side_if side (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign pass_in.valid = pass_in_valid;
  assign pass_in.data = pass_in_data;
  assign pass_in_ready = pass_in.ready;
  assign result_out_valid = result_out.valid;
  assign result_out_data = result_out.data;
  assign result_out.ready = result_out_ready;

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

  abt_filter u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .pass_in(pass_in),
      .result_out(result_out),
      .side(side)
  );
endmodule
