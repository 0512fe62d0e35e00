// Descriptor cache through its flat-port shell for the unit testbench, always enabled
module abt_dsc_tb
  import abt_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    output logic                          in_ready,
    input  logic [ $bits(quad_req_t)-1:0] in_data,
    output logic                          out_valid,
    input  logic                          out_ready,
    output logic [ $bits(quad_dsc_t)-1:0] out_data,
    output logic                          ar_valid,
    input  logic                          ar_ready,
    output logic [          AXI_ID_W-1:0] ar_id,
    output logic [        AXI_ADDR_W-1:0] ar_addr,
    output logic [                   7:0] ar_len,
    input  logic                          r_valid,
    input  logic [          AXI_ID_W-1:0] r_id,
    input  logic [        AXI_DATA_W-1:0] r_data,
    input  logic [                   1:0] r_resp,
    input  logic                          r_last,
    output logic                          border_valid,
    output logic [       DSC_ENTRY_W-1:0] border_entry,
    output logic [                  63:0] border_color,
    input  logic                          unpin_valid,
    input  logic [       DSC_ENTRY_W-1:0] unpin_desc_entry,
    input  logic [       DSC_ENTRY_W-1:0] unpin_samp_entry,
    input  logic                          border_error_valid,
    input  logic                          border_error_record,
    input  logic [       DSC_ENTRY_W-1:0] border_error_desc_entry,
    input  logic [       DSC_ENTRY_W-1:0] border_error_samp_entry,
    input  logic [  $bits(quad_id_t)-1:0] border_error_id,
    input  logic [              PA_W-1:0] desc_base,
    input  logic [        DESC_INDEX_W:0] desc_count,
    input  logic [              PA_W-1:0] samp_base,
    input  logic [        SAMP_INDEX_W:0] samp_count,
    input  logic                          desc_inval_go,
    output logic                          desc_inval_done,
    input  logic                          pf_valid,
    input  logic [      DESC_INDEX_W-1:0] pf_desc_index,
    input  logic [      SAMP_INDEX_W-1:0] pf_samp_index,
    output logic                          fault_valid,
    input  logic                          fault_ready,
    output logic [$bits(fault_rec_t)-1:0] fault_data,
    output logic [$bits(err_count_t)-1:0] err_event
);

  // The simulator can evaluate the flops and assertions once at time zero, from random starting
  // values that include the clock and reset inputs, as if the clock had risen. The units see
  // reset at that evaluation, so that it acts as a reset edge and no assertion checks it.
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic unit_rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign unit_rst_n = rst_n && started;

  cfg_t cfg;

  always_comb begin
    cfg.enable = 1'b1;
    cfg.desc_base = desc_base;
    cfg.desc_count = desc_count;
    cfg.samp_base = samp_base;
    cfg.samp_count = samp_count;
  end

  abt_dsc_flat u_dsc (
      .clk(clk),
      .rst_n(unit_rst_n),
      .quad_in_valid(in_valid),
      .quad_in_data(in_data),
      .quad_in_ready(in_ready),
      .quad_out_valid(out_valid),
      .quad_out_data(out_data),
      .quad_out_ready(out_ready),
      .prefetch_valid(pf_valid),
      .prefetch_desc_index(pf_desc_index),
      .prefetch_samp_index(pf_samp_index),
      .ar_valid(ar_valid),
      .ar_id(ar_id),
      .ar_addr(ar_addr),
      .ar_len(ar_len),
      .ar_ready(ar_ready),
      .r_valid(r_valid),
      .r_id(r_id),
      .r_data(r_data),
      .r_resp(r_resp),
      .r_last(r_last),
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
      .border_error_id(border_error_id),
      .cfg(cfg),
      .desc_inval_go(desc_inval_go),
      .desc_inval_done(desc_inval_done),
      .desc_busy(),
      .fault_out_valid(fault_valid),
      .fault_out_data(fault_data),
      .fault_out_ready(fault_ready),
      .err_event(err_event)
  );
endmodule
