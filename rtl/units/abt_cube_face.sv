// Cube face, face coordinates and face-space derivatives of one lane, in twenty stages.
// The major axis picks the face, and sc, tc and the major magnitude m follow the face
// table. With q = 1/m and a = sc * q, the face coordinate is (a + 1) / 2 and its
// derivative along d is q * (dsc - a * dm) / 2, likewise for t. The cleaned direction
// enters at stage 0 and its two derivative vectors at stage 3.
module abt_cube_face
  import abt_pkg::*;
#(
    localparam int unsigned RECIP_READY = 11,
    localparam int unsigned RATIO_READY = 13,
    localparam int unsigned COORD_READY = 16,
    localparam int unsigned PRODUCT_READY = 15,
    localparam int unsigned NUMERATOR_READY = 18,
    localparam int unsigned DONE = 20,
    localparam int unsigned DERIV_IN = 3,
    localparam int unsigned TERMS = 4,
    localparam int unsigned RECIP_ENABLES = 6,
    // Enable copies: stage 1, the reciprocal, the delay lines by stage, the derivative delay
    // lines by stage, the ratios, the coordinate sums, three units per term and the exit
    localparam int unsigned RECIP_ENABLE = 1,
    localparam int unsigned DELAY_ENABLE = RECIP_ENABLE + RECIP_ENABLES,
    localparam int unsigned DERIV_ENABLE = DELAY_ENABLE + DONE,
    localparam int unsigned RATIO_ENABLE = DERIV_ENABLE + PRODUCT_READY - DERIV_IN,
    localparam int unsigned SUM_ENABLE = RATIO_ENABLE + 3,
    localparam int unsigned TERM_ENABLE = SUM_ENABLE + 3,
    localparam int unsigned EXIT_ENABLE = TERM_ENABLE + 3 * TERMS,
    localparam int unsigned ENABLES = EXIT_ENABLE + 1
) (
    input  logic                           clk,
    input  logic [ENABLES-1:0]             enable,
    input  logic [        2:0][FP32_W-1:0] direction,
    input  logic [        2:0][FP32_W-1:0] deriv_x,
    input  logic [        2:0][FP32_W-1:0] deriv_y,
    output logic [ FP32_W-1:0]             s,
    output logic [ FP32_W-1:0]             t,
    output logic [ FP32_W-1:0]             dsdx,
    output logic [ FP32_W-1:0]             dtdx,
    output logic [ FP32_W-1:0]             dsdy,
    output logic [ FP32_W-1:0]             dtdy,
    output logic [        2:0]             face
);
  localparam logic [FP32_W-1:0] FP32_ZERO = '0;
  localparam logic [FP32_W-1:0] FP32_HALF = 32'h3F00_0000;
  localparam logic [FP32_W-1:0] FP32_ONE = 32'h3F80_0000;

  typedef enum logic [1:0] {
    AXIS_X = 2'd0,
    AXIS_Y = 2'd1,
    AXIS_Z = 2'd2
  } axis_e;

  // Which component feeds sc, tc and m, and with which sign
  typedef struct packed {
    axis_e sc_axis;
    logic  sc_negate;
    axis_e tc_axis;
    logic  tc_negate;
    axis_e ma_axis;
    logic  ma_negate;
  } select_t;

  // Results that replace the computed ones: zero derivatives, and coordinates of one half
  typedef struct packed {
    logic    zero_deriv;
    logic    centre;
    logic [2:0] face;
  } lane_flags_t;

  function automatic logic [FP32_W-1:0] pick(input logic [2:0][FP32_W-1:0] vector,
                                             input axis_e axis, input logic negate);
    logic [FP32_W-1:0] value;
    case (axis)
      AXIS_X:  value = vector[0];
      AXIS_Y:  value = vector[1];
      default: value = vector[2];
    endcase
    pick = {value[31] ^ negate, value[30:0]};
  endfunction

  // Multiply by 0.5; a result below the normal range is flushed
  function automatic logic [FP32_W-1:0] halve(input logic [FP32_W-1:0] value);
    if (value[30:23] == 8'hFF) begin
      halve = value;
    end else if (value[30:23] <= 8'd1) begin
      halve = {value[31], 31'd0};
    end else begin
      halve = {value[31], value[30:23] - 8'd1, value[22:0]};
    end
  endfunction

  function automatic logic is_nan(input logic [FP32_W-2:0] magnitude);
    is_nan = (magnitude[30:23] == 8'hFF) && (magnitude[22:0] != '0);
  endfunction

  // Stage 0: an infinite direction keeps only the signs of its infinite components
  logic        [2:0][FP32_W-1:0] point;
  logic                          any_infinite;
  axis_e                         major;
  select_t                       select;
  lane_flags_t                   flags;

  always_comb begin
    any_infinite = 1'b0;
    for (int axis = 0; axis < 3; axis++) begin
      if (direction[axis][30:0] == 31'h7F80_0000) begin
        any_infinite = 1'b1;
      end
    end
    for (int axis = 0; axis < 3; axis++) begin
      if (!any_infinite) begin
        point[axis] = direction[axis];
      end else if (direction[axis][30:0] == 31'h7F80_0000) begin
        point[axis] = {direction[axis][31], FP32_ONE[30:0]};
      end else begin
        point[axis] = FP32_ZERO;
      end
    end

    // Major axis, ties to z then y
    if (point[2][30:0] >= point[1][30:0] && point[2][30:0] >= point[0][30:0]) begin
      major = AXIS_Z;
    end else if (point[1][30:0] >= point[0][30:0]) begin
      major = AXIS_Y;
    end else begin
      major = AXIS_X;
    end

    select = '0;
    flags  = '0;
    case (major)
      AXIS_X: begin
        select.ma_axis = AXIS_X;
        select.ma_negate = point[0][31];
        select.sc_axis = AXIS_Z;
        select.sc_negate = !point[0][31];
        select.tc_axis = AXIS_Y;
        select.tc_negate = 1'b1;
        flags.face = {2'd0, point[0][31]};
      end
      AXIS_Y: begin
        select.ma_axis = AXIS_Y;
        select.ma_negate = point[1][31];
        select.sc_axis = AXIS_X;
        select.sc_negate = 1'b0;
        select.tc_axis = AXIS_Z;
        select.tc_negate = point[1][31];
        flags.face = {2'd1, point[1][31]};
      end
      default: begin
        select.ma_axis = AXIS_Z;
        select.ma_negate = point[2][31];
        select.sc_axis = AXIS_X;
        select.sc_negate = point[2][31];
        select.tc_axis = AXIS_Y;
        select.tc_negate = 1'b1;
        flags.face = {2'd2, point[2][31]};
      end
    endcase
    flags.centre = (point[0][30:0] == '0) && (point[1][30:0] == '0) && (point[2][30:0] == '0);
    flags.zero_deriv = any_infinite || flags.centre;
  end

  // Stage 1
  logic    [FP32_W-1:0] s1_sc;
  logic    [FP32_W-1:0] s1_tc;
  logic    [FP32_W-1:0] s1_magnitude;
  select_t              s1_select;

  always_ff @(posedge clk) begin
    if (enable[0]) begin
      s1_sc <= pick(point, select.sc_axis, select.sc_negate);
      s1_tc <= pick(point, select.tc_axis, select.tc_negate);
      s1_magnitude <= pick(point, select.ma_axis, select.ma_negate);
      s1_select <= select;
    end
  end

  // Reciprocal, ready at stage 11
  logic [FP32_W-1:0] recip;

  abt_cube_recip u_recip (
      .clk(clk),
      .enable(enable[RECIP_ENABLE+:RECIP_ENABLES]),
      .value(s1_magnitude),
      .recip(recip)
  );

  // Delay lines
  logic        [FP32_W-1:0] sc_delay    [              RECIP_READY-1];
  logic        [FP32_W-1:0] tc_delay    [              RECIP_READY-1];
  select_t                  select_delay[                 DERIV_IN-1];
  lane_flags_t              flags_delay [                       DONE];
  logic        [FP32_W-1:0] recip_delay [NUMERATOR_READY-RECIP_READY];

  always_ff @(posedge clk) begin
    if (enable[DELAY_ENABLE]) begin
      sc_delay[0] <= s1_sc;
      tc_delay[0] <= s1_tc;
      select_delay[0] <= s1_select;
      flags_delay[0] <= flags;
      recip_delay[0] <= recip;
    end
    for (int stage = 1; stage < RECIP_READY - 1; stage++) begin
      if (enable[DELAY_ENABLE+stage]) begin
        sc_delay[stage] <= sc_delay[stage-1];
        tc_delay[stage] <= tc_delay[stage-1];
      end
    end
    for (int stage = 1; stage < DERIV_IN - 1; stage++) begin
      if (enable[DELAY_ENABLE+stage]) begin
        select_delay[stage] <= select_delay[stage-1];
      end
    end
    for (int stage = 1; stage < DONE; stage++) begin
      if (enable[DELAY_ENABLE+stage]) begin
        flags_delay[stage] <= flags_delay[stage-1];
      end
    end
    for (int stage = 1; stage < NUMERATOR_READY - RECIP_READY; stage++) begin
      if (enable[DELAY_ENABLE+stage]) begin
        recip_delay[stage] <= recip_delay[stage-1];
      end
    end
  end

  // Stage 3: derivatives of sc, tc and m along x and y; terms 0 and 1 are along x
  typedef enum int unsigned {
    TERM_SX = 0,
    TERM_TX = 1,
    TERM_SY = 2,
    TERM_TY = 3
  } term_e;

  select_t                         deriv_select;
  logic    [TERMS-1:0][FP32_W-1:0] term_dsc;
  logic    [      1:0][FP32_W-1:0] term_dm;
  logic    [TERMS-1:0][FP32_W-1:0] dsc_delay    [PRODUCT_READY-DERIV_IN];
  logic    [      1:0][FP32_W-1:0] dm_delay     [  RATIO_READY-DERIV_IN];

  assign deriv_select = select_delay[DERIV_IN-2];

  always_comb begin
    term_dsc[TERM_SX] = pick(deriv_x, deriv_select.sc_axis, deriv_select.sc_negate);
    term_dsc[TERM_TX] = pick(deriv_x, deriv_select.tc_axis, deriv_select.tc_negate);
    term_dsc[TERM_SY] = pick(deriv_y, deriv_select.sc_axis, deriv_select.sc_negate);
    term_dsc[TERM_TY] = pick(deriv_y, deriv_select.tc_axis, deriv_select.tc_negate);
    term_dm[0] = pick(deriv_x, deriv_select.ma_axis, deriv_select.ma_negate);
    term_dm[1] = pick(deriv_y, deriv_select.ma_axis, deriv_select.ma_negate);
  end

  always_ff @(posedge clk) begin
    if (enable[DERIV_ENABLE]) begin
      dsc_delay[0] <= term_dsc;
      dm_delay[0]  <= term_dm;
    end
    for (int stage = 1; stage < PRODUCT_READY - DERIV_IN; stage++) begin
      if (enable[DERIV_ENABLE+stage]) begin
        dsc_delay[stage] <= dsc_delay[stage-1];
      end
    end
    for (int stage = 1; stage < RATIO_READY - DERIV_IN; stage++) begin
      if (enable[DERIV_ENABLE+stage]) begin
        dm_delay[stage] <= dm_delay[stage-1];
      end
    end
  end

  // Stage 11: a = sc * q and b = tc * q
  logic [FP32_W-1:0] ratio_s;
  logic [FP32_W-1:0] ratio_t;
  logic [FP32_W-1:0] s13_ratio_s;
  logic [FP32_W-1:0] s13_ratio_t;

  abt_fp32_mul u_ratio_s (
      .clk(clk),
      .enable(enable[RATIO_ENABLE]),
      .a(sc_delay[RECIP_READY-2]),
      .b(recip),
      .product(ratio_s)
  );

  abt_fp32_mul u_ratio_t (
      .clk(clk),
      .enable(enable[RATIO_ENABLE+1]),
      .a(tc_delay[RECIP_READY-2]),
      .b(recip),
      .product(ratio_t)
  );

  always_ff @(posedge clk) begin
    if (enable[RATIO_ENABLE+2]) begin
      s13_ratio_s <= ratio_s;
      s13_ratio_t <= ratio_t;
    end
  end

  // Stage 13: face coordinates (a + 1) / 2, ready at stage 16
  logic [FP32_W-1:0] sum_s;
  logic [FP32_W-1:0] sum_t;
  logic [FP32_W-1:0] coord_s_delay[DONE-COORD_READY+1];
  logic [FP32_W-1:0] coord_t_delay[DONE-COORD_READY+1];

  abt_fp32_add u_sum_s (
      .clk(clk),
      .enable(enable[SUM_ENABLE]),
      .subtract(1'b0),
      .a(s13_ratio_s),
      .b(FP32_ONE),
      .sum(sum_s)
  );

  abt_fp32_add u_sum_t (
      .clk(clk),
      .enable(enable[SUM_ENABLE+1]),
      .subtract(1'b0),
      .a(s13_ratio_t),
      .b(FP32_ONE),
      .sum(sum_t)
  );

  always_ff @(posedge clk) begin
    if (enable[SUM_ENABLE+2]) begin
      coord_s_delay[0] <= halve(sum_s);
      coord_t_delay[0] <= halve(sum_t);
      for (int stage = 1; stage < DONE - COORD_READY + 1; stage++) begin
        coord_s_delay[stage] <= coord_s_delay[stage-1];
        coord_t_delay[stage] <= coord_t_delay[stage-1];
      end
    end
  end

  // Stage 13: a * dm, then dsc - a * dm at stage 15, then q * (...) / 2 at stage 18
  logic [TERMS-1:0][FP32_W-1:0] term_ratio;
  logic [TERMS-1:0][FP32_W-1:0] term_product;
  logic [TERMS-1:0][FP32_W-1:0] s15_product;
  logic [TERMS-1:0][FP32_W-1:0] term_numerator;
  logic [TERMS-1:0][FP32_W-1:0] s18_numerator;
  logic [TERMS-1:0][FP32_W-1:0] term_deriv;
  logic [TERMS-1:0][FP32_W-1:0] lane_deriv;
  logic                         exit_zero_deriv;

  assign term_ratio[TERM_SX] = s13_ratio_s;
  assign term_ratio[TERM_TX] = s13_ratio_t;
  assign term_ratio[TERM_SY] = s13_ratio_s;
  assign term_ratio[TERM_TY] = s13_ratio_t;
  assign exit_zero_deriv = flags_delay[DONE-2].zero_deriv;

  for (genvar term = 0; term < TERMS; term++) begin : g_term
    abt_fp32_mul u_product (
        .clk(clk),
        .enable(enable[TERM_ENABLE+3*term]),
        .a(term_ratio[term]),
        .b(dm_delay[RATIO_READY-DERIV_IN-1][term/2]),
        .product(term_product[term])
    );

    abt_fp32_add u_numerator (
        .clk(clk),
        .enable(enable[TERM_ENABLE+3*term+1]),
        .subtract(1'b1),
        .a(dsc_delay[PRODUCT_READY-DERIV_IN-1][term]),
        .b(s15_product[term]),
        .sum(term_numerator[term])
    );

    abt_fp32_mul u_scale (
        .clk(clk),
        .enable(enable[TERM_ENABLE+3*term+2]),
        .a(recip_delay[NUMERATOR_READY-RECIP_READY-1]),
        .b(s18_numerator[term]),
        .product(term_deriv[term])
    );

    // A NaN face-space derivative reads as +0.0
    always_comb begin
      lane_deriv[term] = halve(term_deriv[term]);
      if (exit_zero_deriv || is_nan(lane_deriv[term][FP32_W-2:0])) begin
        lane_deriv[term] = FP32_ZERO;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable[EXIT_ENABLE]) begin
      s15_product <= term_product;
      s18_numerator <= term_numerator;
      dsdx <= lane_deriv[TERM_SX];
      dtdx <= lane_deriv[TERM_TX];
      dsdy <= lane_deriv[TERM_SY];
      dtdy <= lane_deriv[TERM_TY];
    end
  end

  assign s = flags_delay[DONE-1].centre ? FP32_HALF : coord_s_delay[DONE-COORD_READY];
  assign t = flags_delay[DONE-1].centre ? FP32_HALF : coord_t_delay[DONE-COORD_READY];
  assign face = flags_delay[DONE-1].face;
endmodule
