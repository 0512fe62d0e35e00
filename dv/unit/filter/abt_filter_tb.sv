// Decode followed by filter, each through its flat-port shell, for the unit testbench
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
  logic        texel_valid;
  logic        texel_ready;
  pass_texel_t texel_data;
  logic        unit_rst_n;

  // The ports start at random values, and the first evaluation can see a rising clock edge
  // before the bench drives them. The units and their checkers are held in reset at that edge.
  logic        first_edge_seen = 1'b0;

  always_ff @(posedge clk) begin
    first_edge_seen <= 1'b1;
  end

  assign unit_rst_n = rst_n && first_edge_seen;

  abt_decode_flat u_decode (
      .clk(clk),
      .rst_n(unit_rst_n),
      .pass_in_valid(in_valid),
      .pass_in_data(in_data),
      .pass_in_ready(in_ready),
      .pass_out_valid(texel_valid),
      .pass_out_data(texel_data),
      .pass_out_ready(texel_ready)
  );

  abt_filter_flat u_filter (
      .clk(clk),
      .rst_n(unit_rst_n),
      .pass_in_valid(texel_valid),
      .pass_in_data(texel_data),
      .pass_in_ready(texel_ready),
      .result_out_valid(out_valid),
      .result_out_data(out_data),
      .result_out_ready(out_ready),
      .border_valid(border_valid),
      .border_entry(border_entry),
      .border_color(border_color),
      .unpin_valid(unpin_valid),
      .unpin_desc_entry(unpin_desc_entry),
      .unpin_samp_entry(unpin_samp_entry),
      .border_error_valid(border_error_valid),
      .border_error_record(border_error_record),
      .border_error_desc_entry(border_error_desc_entry),
      .border_error_samp_entry(border_error_samp_entry),
      .border_error_id(border_error_id)
  );
endmodule
