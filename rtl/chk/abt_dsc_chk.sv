// Assertions for the descriptor and sampler cache
module abt_dsc_chk
  import abt_pkg::*;
  import abt_dsc_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        in_valid,
    input logic                        in_ready,
    input logic                        out_valid,
    input logic                        out_ready,
    input quad_dsc_t                   out_data,
    input logic                        fault_valid,
    input logic                        fault_ready,
    input fault_rec_t                  fault_data,
    input logic                        ar_valid,
    input logic                        ar_ready,
    input logic       [  AXI_ID_W-1:0] ar_id,
    input logic       [AXI_ADDR_W-1:0] ar_addr,
    input logic       [           7:0] ar_len,
    input logic                        desc_start,
    input logic                        samp_start,
    input logic                        desc_victim_found,
    input logic                        samp_victim_found,
    input logic                        inval_go,
    input logic                        inval_wait,
    input logic                        inval_done,
    input logic                        fetch_busy,
    input logic                        look_go,
    input logic                        ram_write_desc,
    input logic                        ram_write_samp,
    input logic                        border_fault_push,
    input logic                        border_fault_ready
);

  // Outputs hold while stalled
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && !out_ready) |=> (out_valid && $stable(
      out_data
  )));
  a_fault_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fault_valid && !fault_ready) |=> (fault_valid && $stable(
      fault_data
  )));
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ar_valid && !ar_ready) |=> (ar_valid && $stable(
      ar_id
  ) && $stable(
      ar_addr
  )));

  // Fetch shape
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid |-> (ar_len == 8'd0 && ar_addr[5:0] == '0
                    && ((ar_id & ~((ARID_SAMP_FIRST ^ ARID_DESC_FIRST)
                                   | AXI_ID_W'(DSC_FETCHES - 1))) == ARID_DESC_FIRST)));

  // Quads that fail leave as null DESC_ERROR quads
  a_error_null :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && out_data.req.status == STATUS_DESC_ERROR) |-> out_data.req.null_quad);
  a_empty_null :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && out_data.req.id.lane_mask == '0) |-> out_data.req.null_quad);
  a_fault_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_valid |-> ((fault_data.status == STATUS_DESC_ERROR
                        && fault_data.kind <= FAULT_SAMP_INVALID)
                       || (fault_data.status == STATUS_DATA_ERROR
                           && fault_data.kind == FAULT_DATA)));

  // Border fault records are never dropped
  a_border_room :
  assert property (@(posedge clk) disable iff (!rst_n) border_fault_push |-> border_fault_ready);

  // Fetches start only into a victim, and never while the invalidate waits
  a_start_desc :
  assert property (@(posedge clk) disable iff (!rst_n) desc_start |-> desc_victim_found);
  a_start_samp :
  assert property (@(posedge clk) disable iff (!rst_n) samp_start |-> samp_victim_found);
  a_inval_no_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      (inval_go || inval_wait) |-> !(desc_start || samp_start));
  a_inval_done :
  assert property (@(posedge clk) disable iff (!rst_n) inval_done |-> ($past(
      inval_wait
  ) && !$past(
      fetch_busy
  )));

  // Fills never collide with lookups
  a_fill_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(look_go && (ram_write_desc || ram_write_samp)));
  a_in_ready :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> in_valid);

endmodule

bind abt_dsc abt_dsc_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(quad_in.valid),
    .in_ready(quad_in.ready),
    .out_valid(quad_out.valid),
    .out_ready(quad_out.ready),
    .out_data(quad_out.data),
    .fault_valid(fault_out.valid),
    .fault_ready(fault_out.ready),
    .fault_data(fault_out.data),
    .ar_valid(axi.ar_valid),
    .ar_ready(axi.ar_ready),
    .ar_id(axi.ar_id),
    .ar_addr(axi.ar_addr),
    .ar_len(axi.ar_len),
    .desc_start(desc_start),
    .samp_start(samp_start),
    .desc_victim_found(desc_victim_found),
    .samp_victim_found(samp_victim_found),
    .inval_go(ctrl.desc_inval_go),
    .inval_wait(inval_wait),
    .inval_done(inval_done),
    .fetch_busy(fetch_busy),
    .look_go(look_go),
    .ram_write_desc(ram_write_desc),
    .ram_write_samp(ram_write_samp),
    .border_fault_push(side.border_error_valid && side.border_error_record),
    .border_fault_ready(u_faults.border_fault_ready)
);
