// Checker bound into abt_cube: handshake, order and face-output invariants
module abt_cube_chk
  import abt_pkg::*;
#(
    parameter int unsigned COPIES = 1,
    parameter int unsigned DELAY_PTR_W = 5
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         in_valid,
    input logic                         in_ready,
    // Only the order fields of the input are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input quad_dsc_t                    in_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         out_valid,
    input logic                         out_ready,
    input quad_face_t                   out_data,
    input logic                         entry_cube,
    input logic                         long_busy,
    input logic                         take_short,
    input logic                         take_direct,
    input logic                         entry_from_diff,
    input logic                         short_busy,
    input logic                         direct_exit,
    input logic                         short_exit,
    input logic                         long_exit,
    input logic       [     COPIES-1:0] advance,
    input logic                         exit_cube_read,
    input logic                         exit_cube,
    input logic                         delay_read,
    input logic       [DELAY_PTR_W-1:0] delay_raddr,
    input logic                         delay_write,
    input logic       [DELAY_PTR_W-1:0] delay_waddr
);
  localparam int unsigned DEPTH = 32;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  // Every stage stalls together on its own copy of the registered ready
  a_advance_copies :
  assert property (@(posedge clk) disable iff (!rst_n) advance == {COPIES{in_ready}});

  // The cube flag read from the delay RAM belongs to the quad it was written with
  a_exit_cube :
  assert property (@(posedge clk) disable iff (!rst_n) long_exit |-> exit_cube_read == exit_cube);

  // No word of the delay RAM is read before it has been written after reset
  logic [2**DELAY_PTR_W-1:0] delay_written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delay_written <= '0;
    end else if (delay_write) begin
      delay_written[delay_waddr] <= 1'b1;
    end
  end

  a_delay_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) delay_read |-> delay_written[delay_raddr]);

  a_stall_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !in_ready |=> $stable(
      long_exit
  ) && $stable(
      short_exit
  ) && $stable(
      direct_exit
  ));

  typedef struct packed {
    quad_id_t id;
    op_e      op;
    logic     null_quad;
    status_e  status;
  } order_t;

  logic               in_fire;
  logic               out_fire;
  order_t             order     [DEPTH];
  logic   [PTR_W-1:0] write_ptr;
  logic   [PTR_W-1:0] read_ptr;
  logic   [  PTR_W:0] count;
  order_t             head;

  assign in_fire = in_valid && in_ready;
  assign out_fire = out_valid && out_ready;
  assign head = order[read_ptr];

  // Quads in flight, in order of acceptance
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      count <= '0;
    end else begin
      if (in_fire) begin
        order[write_ptr] <= '{
            id: in_data.req.id,
            op: in_data.req.op,
            null_quad: in_data.req.null_quad,
            status: in_data.req.status
        };
        write_ptr <= write_ptr + 1'b1;
      end
      if (out_fire) begin
        read_ptr <= read_ptr + 1'b1;
      end
      count <= count + (PTR_W + 1)'(in_fire) - (PTR_W + 1)'(out_fire);
    end
  end

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      in_ready
  ) && !$isunknown(
      out_valid
  ));

  // Twenty register stages and the two skid entries hold at most 22 quads
  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) count <= (PTR_W + 1)'(22));

  // A quad enters a shorter path only behind empty longer paths, and never a cube quad
  a_short_behind_empty_long :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_fire && take_short |-> !long_busy && !entry_cube);

  a_direct_behind_empty_paths :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_fire && take_direct |-> !long_busy && !short_busy && !entry_cube && !entry_from_diff);

  a_one_path :
  assert property (@(posedge clk) disable iff (!rst_n) !(take_short && take_direct));

  a_one_exit :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {direct_exit, short_exit, long_exit}
  ));

  a_no_spurious_output :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> count != '0);

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_data.id == head.id && out_data.op == head.op
          && out_data.null_quad == head.null_quad && out_data.status == head.status);

  function automatic logic is_nan(input logic [FP32_W-2:0] magnitude);
    is_nan = (magnitude > 31'h7F80_0000);
  endfunction

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // Inputs are cleaned and NaN differences read as +0.0, so no NaN reaches LOD
    a_no_nan :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !is_nan(
        out_data.lane[lane].s[FP32_W-2:0]
    ) && !is_nan(
        out_data.lane[lane].t[FP32_W-2:0]
    ) && !is_nan(
        out_data.lane[lane].lod[FP32_W-2:0]
    ) && !is_nan(
        out_data.lane[lane].dsdx[FP32_W-2:0]
    ) && !is_nan(
        out_data.lane[lane].dtdx[FP32_W-2:0]
    ) && !is_nan(
        out_data.lane[lane].dsdy[FP32_W-2:0]
    ) && !is_nan(
        out_data.lane[lane].dtdy[FP32_W-2:0]
    ));

    a_layer_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid && out_data.tex.view != VIEW_CUBE |-> out_data.lane[lane].layer <= out_data.tex.layers_m1);

    a_layer_face :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid && out_data.tex.view == VIEW_CUBE && !out_data.null_quad && out_data.status == STATUS_OK |->
            out_data.lane[lane].layer <= LAYER_W'(5));

    a_layer_2d :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid && out_data.tex.view == VIEW_2D |-> out_data.lane[lane].layer == '0);

    a_explicit_no_derivatives :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid && out_data.op == OP_SAMPLE_LOD && out_data.tex.view != VIEW_CUBE |->
            out_data.lane[lane].dsdx == '0 && out_data.lane[lane].dtdx == '0
            && out_data.lane[lane].dsdy == '0 && out_data.lane[lane].dtdy == '0);

    a_coarse_shared :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid && (out_data.op == OP_SAMPLE || out_data.op == OP_SAMPLE_BIAS) && out_data.tex.view != VIEW_CUBE |->
            out_data.lane[lane].dsdx == out_data.lane[0].dsdx && out_data.lane[lane].dtdx == out_data.lane[0].dtdx
            && out_data.lane[lane].dsdy == out_data.lane[0].dsdy && out_data.lane[lane].dtdy == out_data.lane[0].dtdy);
  end
endmodule

bind abt_cube abt_cube_chk #(
    .COPIES(COPIES),
    .DELAY_PTR_W(DELAY_PTR_W)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(quad_in.valid),
    .in_ready(quad_in.ready),
    .in_data(quad_in.data),
    .out_valid(quad_out.valid),
    .out_ready(quad_out.ready),
    .out_data(quad_out.data),
    .entry_cube(entry_cube),
    .long_busy(long_busy),
    .take_short(take_short),
    .take_direct(take_direct),
    .entry_from_diff(entry_from_diff),
    .short_busy(short_valid != '0),
    .direct_exit(direct_valid),
    .short_exit(short_valid[DIFF_READY-1]),
    .long_exit(stage_valid[LATENCY-1]),
    .advance(advance),
    .exit_cube_read(delay_read.cube[0]),
    .exit_cube((delay_out.tex.view == VIEW_CUBE) && !delay_out.null_quad && (delay_out.status == STATUS_OK)),
    .delay_read(u_delay.read),
    .delay_raddr(u_delay.raddr),
    .delay_write(u_delay.write),
    .delay_waddr(u_delay.waddr)
);
