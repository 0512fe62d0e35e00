// Assertions for the APB register block
module abt_regs_chk
  import abt_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     psel,
    input logic                                     penable,
    input logic                                     pwrite,
    input logic [            31:0]                  prdata,
    input logic                                     pready,
    input logic                                     pslverr,
    input logic                                     irq,
    input logic                                     quiet,
    input logic                                     tlb_inval_done,
    input logic                                     texel_inval_done,
    input logic                                     texel_pending,
    input logic                                     desc_pending,
    input logic                                     tlb_pending,
    input logic                                     desc_go,
    input logic                                     tlb_request,
    input logic [ERR_COUNTERS-1:0][EVENT_SUM_W-1:0] err_sum,
    input logic [ERR_COUNTERS-1:0]                  write_counter,
    input logic [ERR_COUNTERS-1:0][           31:0] counter
);

  logic reset_seen;

  abt_reset_seen u_reset_seen (
      .clk  (clk),
      .rst_n(rst_n),
      .seen (reset_seen)
  );

  // APB timing
  a_reset_outputs :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |=> (!pready && !pslverr && (prdata == '0)));
  a_ready_out_of_reset :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> pready);
  // An access set up in reset waits for pready, which rises one edge after reset
  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      rst_n, 2
  ) && psel && penable && pready) |-> $past(
      psel && !penable
  ));
  a_slverr_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> (psel && penable));
  a_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !(psel && !pwrite) |-> (prdata == '0));

  // Invalidates
  a_texel_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      (texel_pending && texel_inval_done) |=> !texel_pending);
  a_desc_go :
  assert property (@(posedge clk) disable iff (!rst_n) desc_go |-> ($past(
      desc_pending && quiet
  ) && desc_pending));
  a_texel_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      (texel_pending && !texel_inval_done) |=> texel_pending);
  a_desc_clear :
  assert property (@(posedge clk) disable iff (!rst_n) (desc_pending && !quiet) |=> desc_pending);
  a_tlb_request :
  assert property (@(posedge clk) disable iff (!rst_n) tlb_request |-> tlb_pending);
  a_tlb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tlb_pending && !tlb_inval_done) |=> tlb_pending);

  // Error counters saturate
  for (genvar index = 0; index < ERR_COUNTERS; index++) begin : g_counter
    a_saturate :
    assert property (@(posedge clk) disable iff (!rst_n)
        ((counter[index] == '1) && !write_counter[index]) |=> (counter[index] == '1));
    a_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!write_counter[index] && (counter[index] <= ~32'(err_sum[index])))
        |=> (counter[index] == $past(
        counter[index]
    ) + 32'($past(
        err_sum[index]
    ))));
  end

  a_irq_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |=> !irq);

endmodule

bind abt_regs abt_regs_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .quiet(quiet),
    .tlb_inval_done(tlb_inval_done),
    .texel_inval_done(ctrl.texel_inval_done),
    .texel_pending(texel_pending),
    .desc_pending(desc_pending),
    .tlb_pending(tlb_pending),
    .desc_go(desc_go),
    .tlb_request(tlb_request),
    .err_sum(err_sum),
    .write_counter(write_counter),
    .counter(counter)
);
