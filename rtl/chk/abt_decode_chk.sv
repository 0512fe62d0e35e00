// Assertions for format decode
module abt_decode_chk
  import abt_pkg::*;
  import abt_filter_pkg::*;
#(
    parameter int unsigned COPIES = 1,
    parameter int unsigned REGISTERS = BPTC_STAGES + 2,
    localparam int unsigned KIND_W = $bits(format_e) + 1,
    // The unit's pass record is the output pass without its colours
    localparam int unsigned COLOR_W = TEXELS_PER_PASS * CHANNELS * $bits(texel_term_t),
    localparam int unsigned RECORD_W = $bits(pass_texel_t) - COLOR_W
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  in_valid,
    input logic                                                  in_ready,
    input pass_raw_t                                             in_data,
    input logic                                                  out_valid,
    input logic                                                  out_ready,
    input pass_texel_t                                           out_data,
    input logic        [REGISTERS-1:0]                           valid,
    input logic        [   COPIES-1:0]                           advance,
    input pass_raw_t                                             held,
    input logic        [REGISTERS-1:1][RECORD_W-1:0]             record,
    input logic        [REGISTERS-1:0][   LANES-1:0][KIND_W-1:0] kind
);

  // Same layout as the unit's pass record
  typedef struct packed {
    pass_mark_t                       mark;
    pass_info_t                       info;
    logic                             xlate_fault;
    logic [VA_W-1:0]                  fault_va;
    texel_ref_t [TEXELS_PER_PASS-1:0] texel;
  } record_t;

  if ($bits(record_t) != RECORD_W) begin : g_record_check
    $error("abt_decode_chk: record layout differs from the unit's");
  end

  localparam int unsigned HELD = 0;
  localparam int unsigned SKID_ENTRIES = 2;
  localparam int unsigned ORDER_DEPTH = 1 << $clog2(REGISTERS + SKID_ENTRIES + 1);
  localparam int unsigned PTR_W = $clog2(ORDER_DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;

  // Records leave out the bank rows and colours, kinds the rest of the record
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic record_t in_record(input pass_raw_t pass);
    record_t value;
    value.mark = pass.mark;
    value.info = pass.info;
    value.xlate_fault = pass.xlate_fault;
    value.fault_va = pass.fault_va;
    value.texel = pass.texel;
    return value;
  endfunction

  function automatic record_t out_record(input pass_texel_t pass);
    record_t value;
    value.mark = pass.mark;
    value.info = pass.info;
    value.xlate_fault = pass.xlate_fault;
    value.fault_va = pass.fault_va;
    value.texel = pass.texel;
    return value;
  endfunction

  function automatic logic [KIND_W-1:0] kind_of(input record_t value);
    return {value.info.format, value.info.srgb};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic in_fire;
  logic out_fire;

  assign in_fire  = in_valid && in_ready;
  assign out_fire = out_valid && out_ready;

  // Output holds while stalled
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && !out_ready) |=> (out_valid && $stable(
      out_data
  )));

  // The pipeline stalls only behind a stalled output, and every register on the same cycle
  a_in_stall :
  assert property (@(posedge clk) disable iff (!rst_n) !in_ready |-> out_valid);
  a_in_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      in_ready
  ) |-> $past(
      out_valid && !out_ready
  ));
  a_advance_copies :
  assert property (@(posedge clk) disable iff (!rst_n) advance == {COPIES{in_ready}});

  // Each valid flag takes the one before it on an advance and holds on a stall
  a_valid_shift :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |=> valid == $past(
      {valid[REGISTERS-2:0], in_valid}
  ));
  a_valid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !in_ready |=> $stable(valid));

  // A register loads only when a pass arrives at it
  a_held_loads :
  assert property (@(posedge clk) disable iff (!rst_n) !in_fire |=> $stable(held));

  for (genvar stage = 1; stage < REGISTERS; stage++) begin : g_stage
    a_record_loads :
    assert property (@(posedge clk) disable iff (!rst_n) !(in_ready && valid[stage-1]) |=> $stable(
        record[stage]
    ));
  end

  // The lane copies of the format follow the pass they belong to
  a_held_kind :
  assert property (@(posedge clk) disable iff (!rst_n) valid[HELD] |-> kind[HELD] == {LANES{kind_of(
      in_record(held)
  )}});

  for (genvar stage = 1; stage < REGISTERS; stage++) begin : g_kind
    a_record_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid[stage] |-> kind[stage] == {LANES{kind_of(
        record_t'(record[stage])
    )}});
  end

  // Passes leave in the order they came, each exactly once and with its own record.
  // Those not in a register wait in the two skid entries.
  record_t               order        [ORDER_DEPTH];
  logic    [  PTR_W-1:0] write_ptr;
  logic    [  PTR_W-1:0] read_ptr;
  logic    [COUNT_W-1:0] count;
  logic    [COUNT_W-1:0] in_registers;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (in_fire) begin
        order[write_ptr] <= in_record(in_data);
        write_ptr <= write_ptr + 1'b1;
      end
      if (out_fire) begin
        read_ptr <= read_ptr + 1'b1;
      end
      count <= count + COUNT_W'(in_fire) - COUNT_W'(out_fire);
    end
  end

  always_comb begin
    in_registers = '0;
    for (int stage = 0; stage < REGISTERS; stage++) begin
      in_registers += COUNT_W'(valid[stage]);
    end
  end

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      count >= in_registers && count <= in_registers + COUNT_W'(SKID_ENTRIES));
  a_out_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count > in_registers));
  a_out_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_record(
      out_data
  ) == order[read_ptr]);

  // Texels that are not read carry zero colour
  for (genvar texel = 0; texel < TEXELS_PER_PASS; texel++) begin : g_texel
    logic read;
    logic bc7;
    logic bc6h;

    assign read = out_data.texel[texel].valid && !out_data.texel[texel].border
        && !out_data.texel[texel].corner;
    assign bc7 = out_data.info.format == FMT_BC7;
    assign bc6h = out_data.info.format inside {FMT_BC6H_UF16, FMT_BC6H_SF16};

    a_unread_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid && !read |-> out_data.color[texel] == '0);

    // BC7 and BC6H never give a NaN, BC6H_UF16 is never negative or infinite,
    // and BC6H alpha is one
    for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
      a_bptc_no_nan :
      assert property (@(posedge clk) disable iff (!rst_n)
          out_valid && read && (bc7 || bc6h) |-> !out_data.color[texel][channel].is_nan);
      a_bc6h_unsigned :
      assert property (@(posedge clk) disable iff (!rst_n)
          out_valid && read && out_data.info.format == FMT_BC6H_UF16
          |-> !out_data.color[texel][channel].sign && !out_data.color[texel][channel].is_inf);
    end

    a_bc6h_alpha :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid && read && bc6h |-> out_data.color[texel][CHANNELS-1] == fp16_term(
        16'h3C00
    ));
  end

endmodule

bind abt_decode abt_decode_chk #(
    .COPIES(COPIES),
    .REGISTERS(REGISTERS)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(pass_in.valid),
    .in_ready(pass_in.ready),
    .in_data(pass_in.data),
    .out_valid(pass_out.valid),
    .out_ready(pass_out.ready),
    .out_data(pass_out.data),
    .valid(valid),
    .advance(advance),
    .held(held),
    .record(record),
    .kind(kind)
);
