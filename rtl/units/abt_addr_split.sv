// Sub-pass split. A sub-pass may name one line per tag bank, and texels that share a data
// bank must come from one line. A pass that breaks either rule is sent as several
// sub-passes. Each cycle takes every remaining texel that conflicts with no earlier
// remaining texel, then, among the texels left that conflict with none of those, applies
// the same rule once more. The first remaining texel always goes, so a pass ends after at
// most 16 cycles, and two rounds come close to a sequential greedy pick. Border and corner
// texels need no line and go with the first sub-pass.
// The pass register loads in groups of bits, each group on its own copy of the valid flag
// and of the output ready, so the load enable never drives more than one group.
module abt_addr_split
  import abt_pkg::*;
  import abt_addr_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    output logic                        in_ready,
    input  pass_foot_t                  in_pass,
    output logic                        out_valid,
    input  logic       [SPLIT_GROUPS:0] out_ready,
    output subpass_t                    out_sub
);
  typedef logic [TEXELS_PER_PASS-1:0] texel_mask_t;

  pass_foot_t                                                pass_q;
  logic                                                      pass_valid;
  logic                                                      first_q;
  texel_mask_t                                               remaining;
  texel_mask_t                                               needs_line;
  logic        [   TEXELS_PER_PASS-1:0][TEXELS_PER_PASS-1:0] conflict;
  logic        [   TEXELS_PER_PASS-1:0][TEXELS_PER_PASS-1:0] conflict_next;
  texel_mask_t                                               needs_line_next;
  texel_mask_t                                               first_round;
  texel_mask_t                                               candidate;
  texel_mask_t                                               take;
  logic                                                      last_take;
  logic        [      SPLIT_GROUPS-1:0]                      valid_copy;
  logic        [$bits(pass_foot_t)-1:0]                      pass_bits;

  // Conflicts of an incoming pass, entry [j][k] for j < k
  always_comb begin
    for (int k = 0; k < TEXELS_PER_PASS; k++) begin
      needs_line_next[k] = in_pass.texel[k].valid && !in_pass.texel[k].border
          && !in_pass.texel[k].corner;
    end
    conflict_next = '0;
    for (int j = 0; j < TEXELS_PER_PASS; j++) begin
      for (int k = j + 1; k < TEXELS_PER_PASS; k++) begin
        conflict_next[j][k] = needs_line_next[j] && needs_line_next[k]
            && (in_pass.texel_va[j] != in_pass.texel_va[k])
            && ((in_pass.texel[j].line == in_pass.texel[k].line)
                || (in_pass.texel[j].bank == in_pass.texel[k].bank));
      end
    end
  end

  // Texels of this sub-pass, in two rounds
  function automatic texel_mask_t unblocked(texel_mask_t set,
                                            logic [TEXELS_PER_PASS-1:0][TEXELS_PER_PASS-1:0] pairs);
    texel_mask_t free;
    free = set;
    for (int k = 0; k < TEXELS_PER_PASS; k++) begin
      for (int j = 0; j < k; j++) begin
        if (set[j] && pairs[j][k]) begin
          free[k] = 1'b0;
        end
      end
    end
    return free;
  endfunction

  always_comb begin
    first_round = unblocked(remaining, conflict);
    candidate   = remaining & ~first_round;
    for (int k = 0; k < TEXELS_PER_PASS; k++) begin
      for (int j = 0; j < TEXELS_PER_PASS; j++) begin
        if (first_round[j] && (((j < k) && conflict[j][k]) || ((k < j) && conflict[k][j]))) begin
          candidate[k] = 1'b0;
        end
      end
    end
    take = first_round | unblocked(candidate, conflict);
    last_take = (remaining & ~take) == '0;
  end

  assign in_ready = !pass_valid || (out_ready[0] && last_take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_valid <= 1'b0;
    end else if (in_ready) begin
      pass_valid <= in_valid;
    end
  end

  abt_reg_copies #(
      .COPIES(SPLIT_GROUPS)
  ) u_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .next (in_ready ? in_valid : pass_valid),
      .copy (valid_copy)
  );

  // Pass register by groups; each group's enable repeats in_ready from its own copies
  for (genvar group = 0; group < SPLIT_GROUPS; group++) begin : g_group
    localparam int unsigned LOW = group * SPLIT_GROUP_W;
    localparam int unsigned BITS = ($bits(
        pass_foot_t
    ) - LOW < SPLIT_GROUP_W) ? $bits(
        pass_foot_t
    ) - LOW : SPLIT_GROUP_W;

    always_ff @(posedge clk) begin
      if (!valid_copy[group] || (out_ready[1+group] && last_take)) begin
        pass_bits[LOW+:BITS] <= in_pass[LOW+:BITS];
      end
    end
  end

  assign pass_q = pass_foot_t'(pass_bits);

  always_ff @(posedge clk) begin
    if (in_ready) begin
      conflict <= conflict_next;
      needs_line <= needs_line_next;
      first_q <= 1'b1;
      for (int k = 0; k < TEXELS_PER_PASS; k++) begin
        remaining[k] <= in_pass.texel[k].valid;
      end
    end else if (out_ready[0]) begin
      first_q   <= 1'b0;
      remaining <= remaining & ~take;
    end
  end

  // Sub-pass payload, lines by tag bank. Every texel taken for one tag bank has the same
  // line, so an OR of the selected addresses picks it without a priority chain.
  always_comb begin
    out_sub = '0;
    out_sub.mark.first_sub = first_q;
    out_sub.mark.last_sub = last_take;
    out_sub.mark.last_pass = pass_q.mark.last_pass;
    out_sub.mark.null_pass = pass_q.mark.null_pass;
    out_sub.info = pass_q.info;
    for (int k = 0; k < TEXELS_PER_PASS; k++) begin
      if (take[k]) begin
        out_sub.texel[k] = pass_q.texel[k];
      end
    end
    for (int b = 0; b < TAG_BANKS; b++) begin
      for (int k = 0; k < TEXELS_PER_PASS; k++) begin
        if (take[k] && needs_line[k] && (pass_q.texel[k].line == TAG_BANK_W'(b))) begin
          out_sub.line_valid[b] = 1'b1;
          out_sub.line_va[b] = out_sub.line_va[b] | pass_q.texel_va[k];
        end
      end
    end
  end

  assign out_valid = pass_valid;
endmodule
