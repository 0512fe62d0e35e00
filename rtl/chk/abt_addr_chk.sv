// Assertions for the addressing unit
module abt_addr_chk
  import abt_pkg::*;
  import abt_addr_pkg::*;
#(
    parameter int unsigned COPIES = 1,
    parameter int unsigned SPLIT_COPIES = 1
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            quad_valid,
    input logic                            quad_ready,
    input quad_lod_t                       quad,
    input logic                            sub_valid,
    input logic                            sub_ready,
    input subpass_t                        sub,
    input logic                            split_valid,
    input logic      [TEXELS_PER_PASS-1:0] split_remaining,
    input logic      [TEXELS_PER_PASS-1:0] split_take,
    input logic      [         COPIES-1:0] advance,
    input logic      [   SPLIT_COPIES-1:0] split_ready,
    input logic      [     COORD_STAGES:1] side_valid,
    input logic      [      FOOT_STAGES:1] foot_valid
);
  logic inside_pass;
  logic bank_clash;
  logic stray_line;
  logic missing_line;
  logic bad_lane;

  // Handshakes
  quad_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      quad_valid && !quad_ready |=> quad_valid && $stable(
      quad
  ))
  else $error("quad_in changed while it waited for its last pass");

  sub_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sub_valid && !sub_ready |=> sub_valid && $stable(
      sub
  ))
  else $error("sub_out changed while stalled");

  // Every register stage stalls together on its own copy of the registered ready
  advance_copies :
  assert property (@(posedge clk) disable iff (!rst_n) advance == {COPIES{advance[0]}})
  else $error("copies of the stall enable differ");

  split_ready_copies :
  assert property (@(posedge clk) disable iff (!rst_n) split_ready == {SPLIT_COPIES{split_ready[0]}})
  else $error("copies of the splitter's output ready differ");

  stall_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !advance[0] |=> $stable(
      side_valid
  ) && $stable(
      foot_valid
  ))
  else $error("a stage moved while the pipeline stalled");

  // Quad contract from LOD: probe counts, the quad's largest count, and a coarser level for
  // every blending lane
  always_comb begin
    logic [PROBE_W-1:0] largest;
    largest  = PROBE_W'(1);
    bad_lane = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      if (quad.lane[l].active && !quad.null_quad) begin
        if (quad.lane[l].probes > largest) begin
          largest = quad.lane[l].probes;
        end
        if ((quad.lane[l].probes == '0) || (quad.lane[l].probes > PROBE_W'(MAX_ANISO))
            || (quad.lane[l].probes > quad.max_probes)) begin
          bad_lane = 1'b1;
        end
        if (quad.lane[l].blend && (quad.lane[l].level >= quad.tex.levels_m1)) begin
          bad_lane = 1'b1;
        end
      end
    end
    if (!quad.null_quad && (quad.status == STATUS_OK) && (quad.max_probes != largest)) begin
      bad_lane = 1'b1;
    end
  end

  quad_lanes_sane :
  assert property (@(posedge clk) disable iff (!rst_n) quad_valid |-> !bad_lane)
  else $error("quad_in probe counts or blend level out of range");

  // Sub-pass marks in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inside_pass <= 1'b0;
    end else if (sub_valid && sub_ready) begin
      inside_pass <= !sub.mark.last_sub;
    end
  end

  first_sub_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      sub_valid |-> (sub.mark.first_sub == !inside_pass))
  else $error("first_sub out of order");

  null_pass_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      sub_valid && sub.mark.null_pass |->
      sub.mark.first_sub && sub.mark.last_sub && sub.mark.last_pass && (sub.line_valid == '0))
  else $error("null pass with lines or more than one sub-pass");

  // One line per tag bank and per data bank, and every line used
  always_comb begin
    bank_clash   = 1'b0;
    missing_line = 1'b0;
    stray_line   = 1'b0;
    for (int b = 0; b < TAG_BANKS; b++) begin
      logic used;
      used = 1'b0;
      for (int k = 0; k < TEXELS_PER_PASS; k++) begin
        if (sub.texel[k].valid && !sub.texel[k].border && !sub.texel[k].corner
            && (sub.texel[k].line == TAG_BANK_W'(b))) begin
          used = 1'b1;
        end
      end
      if (sub.line_valid[b] != used) begin
        stray_line   = stray_line || sub.line_valid[b];
        missing_line = missing_line || used;
      end
    end
    for (int j = 0; j < TEXELS_PER_PASS; j++) begin
      for (int k = j + 1; k < TEXELS_PER_PASS; k++) begin
        if (sub.texel[j].valid && !sub.texel[j].border && !sub.texel[j].corner
            && sub.texel[k].valid && !sub.texel[k].border && !sub.texel[k].corner
            && (sub.texel[j].bank == sub.texel[k].bank)
            && (sub.texel[j].line != sub.texel[k].line)) begin
          bank_clash = 1'b1;
        end
      end
    end
  end

  data_bank_one_line :
  assert property (@(posedge clk) disable iff (!rst_n) sub_valid |-> !bank_clash)
  else $error("two lines in one data bank");

  lines_match_texels :
  assert property (@(posedge clk) disable iff (!rst_n) sub_valid |-> !stray_line && !missing_line)
  else $error("line_valid does not match the texels of the sub-pass");

  // The splitter always makes progress
  split_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      split_valid && (split_remaining != '0) |-> (split_take != '0))
  else $error("split took no texel");
endmodule

bind abt_addr abt_addr_chk #(
    .COPIES(COPIES),
    .SPLIT_COPIES(SPLIT_COPIES)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .quad_valid(quad_in.valid),
    .quad_ready(quad_in.ready),
    .quad(quad_in.data),
    .sub_valid(sub_out.valid),
    .sub_ready(sub_out.ready),
    .sub(sub_out.data),
    .split_valid(u_split.pass_valid),
    .split_remaining(u_split.remaining),
    .split_take(u_split.take),
    .advance(advance),
    .split_ready(split_ready),
    .side_valid(side_valid),
    .foot_valid(foot_valid)
);
