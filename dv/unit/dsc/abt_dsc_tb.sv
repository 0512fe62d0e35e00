// Descriptor cache with flat ports for the unit testbench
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
  abt_stream_if #(
      .payload_t(quad_req_t)
  ) quad_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(quad_dsc_t)
  ) quad_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_stream_if #(
      .payload_t(fault_rec_t)
  ) fault_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_axi_rd_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_dsc_side_if side (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_ctrl_if ctrl (
      .clk  (clk),
      .rst_n(rst_n)
  );
  abt_prefetch_if prefetch (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign quad_in.valid = in_valid;
  assign quad_in.data = in_data;
  assign in_ready = quad_in.ready;
  assign out_valid = quad_out.valid;
  assign out_data = quad_out.data;
  assign quad_out.ready = out_ready;
  assign fault_valid = fault_out.valid;
  assign fault_data = fault_out.data;
  assign fault_out.ready = fault_ready;
  assign ar_valid = axi.ar_valid;
  assign ar_id = axi.ar_id;
  assign ar_addr = axi.ar_addr;
  assign ar_len = axi.ar_len;
  assign axi.ar_ready = ar_ready;
  assign axi.r_valid = r_valid;
  assign axi.r_id = r_id;
  assign axi.r_data = r_data;
  assign axi.r_resp = r_resp;
  assign axi.r_last = r_last;
  assign border_valid = side.border_valid;
  assign border_entry = side.border_entry;
  assign border_color = side.border_color;
  assign side.unpin_valid = unpin_valid;
  assign side.unpin_desc_entry = unpin_desc_entry;
  assign side.unpin_samp_entry = unpin_samp_entry;
  assign side.border_error_valid = border_error_valid;
  assign side.border_error_record = border_error_record;
  assign side.border_error_desc_entry = border_error_desc_entry;
  assign side.border_error_samp_entry = border_error_samp_entry;
  assign side.border_error_id = border_error_id;
  assign ctrl.cfg.enable = 1'b1;
  assign ctrl.cfg.desc_base = desc_base;
  assign ctrl.cfg.desc_count = desc_count;
  assign ctrl.cfg.samp_base = samp_base;
  assign ctrl.cfg.samp_count = samp_count;
  assign ctrl.texel_inval_pending = 1'b0;
  assign ctrl.desc_inval_pending = 1'b0;
  assign ctrl.desc_inval_go = desc_inval_go;
  assign ctrl.tlb_inval_req = 1'b0;
  assign desc_inval_done = ctrl.desc_inval_done;
  assign prefetch.valid = pf_valid;
  assign prefetch.desc_index = pf_desc_index;
  assign prefetch.samp_index = pf_samp_index;

  abt_dsc u_dsc (
      .clk(clk),
      .rst_n(rst_n),
      .quad_in(quad_in),
      .quad_out(quad_out),
      .prefetch(prefetch),
      .axi(axi),
      .side(side),
      .ctrl(ctrl),
      .fault_out(fault_out),
      .err_event(err_event)
  );
endmodule
