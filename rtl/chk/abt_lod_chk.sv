// Checker bound into abt_lod: handshake, order and per-lane result invariants
module abt_lod_chk
  import abt_pkg::*;
#(
    parameter int unsigned STAGES = 5,
    parameter int unsigned COPIES = 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    in_valid,
    input logic                    in_ready,
    input logic       [COPIES-1:0] advance,
    input logic       [STAGES-1:0] stage_valid,
    // Only the order fields of the input are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input quad_face_t              in_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    out_valid,
    input logic                    out_ready,
    input quad_lod_t               out_data
);
  localparam int unsigned DEPTH = 8;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  typedef struct packed {
    quad_id_t id;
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
  logic               usable;

  assign in_fire = in_valid && in_ready;
  assign out_fire = out_valid && out_ready;
  assign head = order[read_ptr];
  assign usable = !out_data.null_quad && out_data.status == STATUS_OK;

  // Quads in flight, in order of acceptance
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      count <= '0;
    end else begin
      if (in_fire) begin
        order[write_ptr] <= '{
            id: in_data.id,
            null_quad: in_data.null_quad,
            status: in_data.status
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

  // Every stage and lane stalls together on its own copy of the registered ready
  a_advance_copies :
  assert property (@(posedge clk) disable iff (!rst_n) advance == {COPIES{in_ready}});

  a_stall_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !in_ready |=> $stable(stage_valid));

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      in_ready
  ) && !$isunknown(
      out_valid
  ));

  // Five register stages and the two skid entries hold at most seven quads
  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) count <= (PTR_W + 1)'(7));

  a_no_spurious_output :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> count != '0);

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_data.id == head.id && out_data.null_quad == head.null_quad && out_data.status == head.status);

  a_max_probes_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_data.max_probes >= PROBE_W'(1) && out_data.max_probes <= PROBE_W'(MAX_ANISO));

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_active_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid |-> out_data.lane[lane].active == (usable && out_data.id.lane_mask[lane]));

    a_inactive_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid && !out_data.lane[lane].active |-> out_data.lane[lane] == '0);

    a_probes_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid && out_data.lane[lane].active |->
            out_data.lane[lane].probes >= PROBE_W'(1) && out_data.lane[lane].probes <= out_data.max_probes
            && out_data.lane[lane].probes <= out_data.samp.max_aniso);

    a_single_probe_no_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid && out_data.lane[lane].probes == PROBE_W'(1) |->
            out_data.lane[lane].probe_ds == '0 && out_data.lane[lane].probe_dt == '0);

    a_level_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid |-> out_data.lane[lane].level <= out_data.tex.levels_m1);

    a_blend_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid |-> out_data.lane[lane].blend == (out_data.lane[lane].level_frac != '0));

    a_blend_linear_only :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid && out_data.lane[lane].blend |->
            out_data.samp.mip_mode == MIP_LINEAR && out_data.lane[lane].level < out_data.tex.levels_m1);
  end
endmodule

bind abt_lod abt_lod_chk #(
    .STAGES(STAGES),
    .COPIES(COPIES)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(quad_in.valid),
    .in_ready(quad_in.ready),
    .advance(advance),
    .stage_valid(stage_valid),
    .in_data(quad_in.data),
    .out_valid(quad_out.valid),
    .out_ready(quad_out.ready),
    .out_data(quad_out.data)
);
