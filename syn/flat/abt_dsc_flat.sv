// Flat-port shell of abt_dsc for synthesis on its own
module abt_dsc_flat
  import abt_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          quad_in_valid,
    input  quad_req_t                     quad_in_data,
    output logic                          quad_in_ready,
    output logic                          quad_out_valid,
    output quad_dsc_t                     quad_out_data,
    input  logic                          quad_out_ready,
    input  logic                          prefetch_valid,
    input  logic       [DESC_INDEX_W-1:0] prefetch_desc_index,
    input  logic       [SAMP_INDEX_W-1:0] prefetch_samp_index,
    output logic                          ar_valid,
    output logic       [    AXI_ID_W-1:0] ar_id,
    output logic       [  AXI_ADDR_W-1:0] ar_addr,
    output logic       [             7:0] ar_len,
    input  logic                          ar_ready,
    input  logic                          r_valid,
    input  logic       [    AXI_ID_W-1:0] r_id,
    input  logic       [  AXI_DATA_W-1:0] r_data,
    input  logic       [             1:0] r_resp,
    input  logic                          r_last,
    output logic                          border_valid,
    output logic       [ DSC_ENTRY_W-1:0] border_entry,
    output logic       [            63:0] border_color,
    input  logic                          unpin_valid,
    input  logic       [ DSC_ENTRY_W-1:0] unpin_desc_entry,
    input  logic       [ DSC_ENTRY_W-1:0] unpin_samp_entry,
    input  logic                          border_error_valid,
    input  logic                          border_error_record,
    input  logic       [ DSC_ENTRY_W-1:0] border_error_desc_entry,
    input  logic       [ DSC_ENTRY_W-1:0] border_error_samp_entry,
    input  quad_id_t                      border_error_id,
    input  cfg_t                          cfg,
    input  logic                          desc_inval_go,
    output logic                          desc_inval_done,
    output logic                          desc_busy,
    output logic                          fault_out_valid,
    output fault_rec_t                    fault_out_data,
    input  logic                          fault_out_ready,
    output err_count_t                    err_event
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
  abt_prefetch_if prefetch (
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
  abt_stream_if #(
      .payload_t(fault_rec_t)
  ) fault_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign quad_in.valid = quad_in_valid;
  assign quad_in.data = quad_in_data;
  assign quad_in_ready = quad_in.ready;
  assign quad_out_valid = quad_out.valid;
  assign quad_out_data = quad_out.data;
  assign quad_out.ready = quad_out_ready;

  assign prefetch.valid = prefetch_valid;
  assign prefetch.desc_index = prefetch_desc_index;
  assign prefetch.samp_index = prefetch_samp_index;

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

  assign ctrl.cfg = cfg;
  assign ctrl.desc_inval_go = desc_inval_go;
  assign desc_inval_done = ctrl.desc_inval_done;
  assign desc_busy = ctrl.desc_busy;

  assign fault_out_valid = fault_out.valid;
  assign fault_out_data = fault_out.data;
  assign fault_out.ready = fault_out_ready;

  abt_dsc u_unit (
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
