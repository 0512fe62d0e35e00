// Micro-TLB with 32 entries for 4 KiB and 64 KiB pages. A lookup is compared against every entry
// as it arrives and resolved in the next stage: a hit answers at once, a miss joins the walk
// already outstanding for its 4 KiB page or starts one of eight walks. Each walk keeps the ids of
// up to 16 waiting requesters, and when the walk returns they are answered one per clock ahead of
// hits. A further miss to the page waits in the resolve stage and takes the walk's answer directly.
module abt_utlb
  import abt_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
           abt_xlate_if.tlb                 xlate,
           abt_ctrl_if.utlb                 ctrl,
    output logic                            mmu_req_valid,
    input  logic                            mmu_req_ready,
    output logic            [WALK_ID_W-1:0] mmu_req_id,
    output logic            [    VPN_W-1:0] mmu_req_vpn,
    input  logic                            mmu_rsp_valid,
    output logic                            mmu_rsp_ready,
    input  logic            [WALK_ID_W-1:0] mmu_rsp_id,
    input  logic            [    PPN_W-1:0] mmu_rsp_ppn,
    input  logic                            mmu_rsp_page_size,
    input  logic            [          1:0] mmu_rsp_fault,
    output logic                            inval_done,
    output err_count_t                      err_event
);
  localparam int unsigned ENTRY_W = $clog2(UTLB_ENTRIES);
  localparam int unsigned REQUESTER_W = 8;
  localparam int unsigned WAITERS = 16;
  localparam int unsigned WAITER_W = $clog2(WAITERS);
  localparam int unsigned WAIT_COUNT_W = WAITER_W + 1;
  localparam int unsigned LARGE_PAGE_W = 4;

  typedef struct packed {
    logic [VPN_W-1:0] vpn;
    logic [PPN_W-1:0] ppn;
    logic             big_page;
  } tlb_entry_t;

  typedef struct packed {
    logic [REQUESTER_W-1:0] id;
    logic [VPN_W-1:0]       vpn;
  } lookup_t;

  typedef enum logic [1:0] {
    WALK_FREE  = 2'd0,
    WALK_ISSUE = 2'd1,
    WALK_WAIT  = 2'd2,
    WALK_DRAIN = 2'd3
  } walk_state_e;

  typedef enum logic [1:0] {
    INVAL_IDLE  = 2'd0,
    INVAL_DRAIN = 2'd1,
    INVAL_DONE  = 2'd2
  } inval_state_e;

  function automatic logic [PPN_W-1:0] page_ppn(input logic [PPN_W-1:0] ppn, input logic big_page,
                                                input logic [LARGE_PAGE_W-1:0] vpn_low);
    return big_page ? {ppn[PPN_W-1:LARGE_PAGE_W], vpn_low} : ppn;
  endfunction

  // Entries
  tlb_entry_t   [UTLB_ENTRIES-1:0] entry_q;
  logic         [UTLB_ENTRIES-1:0] entry_parity_q;
  logic         [UTLB_ENTRIES-1:0] entry_valid_q;
  logic         [UTLB_ENTRIES-1:0] entry_good;
  logic         [     ENTRY_W-1:0] replace_q;
  logic         [UTLB_ENTRIES-1:0] fill_onehot;
  logic                            fill;

  // Walks
  walk_state_e                     walk_state_q    [WALKS];
  logic         [       VPN_W-1:0] walk_vpn_q      [WALKS];
  logic         [       PPN_W-1:0] walk_ppn_q      [WALKS];
  logic         [       WALKS-1:0] walk_big_q;
  logic         [       WALKS-1:0] walk_fault_q;
  logic         [WAIT_COUNT_W-1:0] walk_count_q    [WALKS];
  logic         [WAIT_COUNT_W-1:0] walk_next_q     [WALKS];
  logic         [ REQUESTER_W-1:0] waiter_q        [WALKS] [WAITERS];
  logic         [       WALKS-1:0] walk_free;
  logic         [       WALKS-1:0] walk_match;
  logic         [       WALKS-1:0] walk_issue;
  logic         [       WALKS-1:0] walk_answer;
  logic         [       WALKS-1:0] walk_empty;
  logic                            all_walks_free;

  // Lookup pipeline
  lookup_t                         req_lookup;
  logic         [UTLB_ENTRIES-1:0] req_match;
  logic                            spare_valid_q;
  lookup_t                         spare_q;
  logic         [UTLB_ENTRIES-1:0] spare_match_q;
  logic                            l2_load;
  logic                            l2_valid_q;
  lookup_t                         l2_q;
  logic         [UTLB_ENTRIES-1:0] l2_match_q;
  logic         [UTLB_ENTRIES-1:0] l2_match;
  logic                            l2_any;
  logic         [     ENTRY_W-1:0] l2_first;
  tlb_entry_t                      l2_entry;
  logic                            l2_hit;
  logic                            l2_parity_error;
  logic                            l2_miss;
  logic                            l2_merge_found;
  logic         [   WALK_ID_W-1:0] l2_merge_walk;
  logic                            l2_merge;
  logic                            l2_new_found;
  logic         [   WALK_ID_W-1:0] l2_new_walk;
  logic                            l2_start;
  logic                            l2_answer;
  logic                            l2_list_full;
  logic                            l2_late;
  logic                            l2_done;

  // Answers from returned walks
  logic                            drain_found;
  logic         [   WALK_ID_W-1:0] drain_walk;
  logic         [ REQUESTER_W-1:0] drain_id;

  // MMU port
  logic                            mmu_req_valid_q;
  logic         [   WALK_ID_W-1:0] mmu_req_id_q;
  logic         [       VPN_W-1:0] mmu_req_vpn_q;
  logic                            mmu_load;
  logic                            issue_found;
  logic         [   WALK_ID_W-1:0] issue_walk;
  logic                            mmu_rsp_ready_q;
  logic                            mmu_rsp_fire;
  logic                            mmu_rsp_taken;

  // Responses and invalidate
  logic                            rsp_valid_q;
  logic         [ REQUESTER_W-1:0] rsp_id_q;
  logic         [       PPN_W-1:0] rsp_ppn_q;
  logic                            rsp_fault_q;
  inval_state_e                    inval_state_q;
  logic                            inval_clear;
  logic                            inval_done_q;
  logic                            parity_event_q;
  logic                            fault_event_q;

  // Compare stage: a request is compared as it arrives. While the resolve stage is busy it
  // waits in the spare register with its matches, which keeps req_ready a flop output.
  assign req_lookup = {xlate.req_id, xlate.req_vpn};
  assign xlate.req_ready = !spare_valid_q;
  assign l2_load = !l2_valid_q || l2_done;

  always_comb begin
    for (int i = 0; i < UTLB_ENTRIES; i++) begin
      if (entry_q[i].big_page) begin
        req_match[i] = entry_valid_q[i]
                       && (entry_q[i].vpn[VPN_W-1:LARGE_PAGE_W] == xlate.req_vpn[VPN_W-1:LARGE_PAGE_W]);
      end else begin
        req_match[i] = entry_valid_q[i] && (entry_q[i].vpn == xlate.req_vpn);
      end
      entry_good[i] = !(^{entry_q[i], entry_parity_q[i]});
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spare_valid_q <= 1'b0;
      l2_valid_q <= 1'b0;
    end else if (l2_load) begin
      spare_valid_q <= 1'b0;
      l2_valid_q <= spare_valid_q || xlate.req_valid;
    end else if (xlate.req_valid) begin
      spare_valid_q <= 1'b1;
    end
  end

  // An entry refilled after the compare no longer counts as a match
  always_ff @(posedge clk) begin
    if (l2_load) begin
      l2_q <= spare_valid_q ? spare_q : req_lookup;
      l2_match_q <= (spare_valid_q ? spare_match_q : req_match) & ~fill_onehot;
    end else begin
      l2_match_q <= l2_match_q & ~fill_onehot;
    end
    if (!l2_load && !spare_valid_q) begin
      spare_q <= req_lookup;
      spare_match_q <= req_match & ~fill_onehot;
    end else begin
      spare_match_q <= spare_match_q & ~fill_onehot;
    end
  end

  // Resolve stage: the lowest matching entry answers unless its parity is bad
  assign l2_match = l2_match_q & entry_valid_q;

  always_comb begin
    l2_first = '0;
    for (int i = UTLB_ENTRIES - 1; i >= 0; i--) begin
      if (l2_match[i]) begin
        l2_first = ENTRY_W'(i);
      end
    end
  end

  assign l2_any = |l2_match;
  assign l2_entry = entry_q[l2_first];
  assign l2_hit = l2_valid_q && l2_any && entry_good[l2_first];
  assign l2_parity_error = l2_valid_q && l2_any && !entry_good[l2_first];
  assign l2_miss = l2_valid_q && !l2_hit;

  always_comb begin
    for (int w = 0; w < WALKS; w++) begin
      walk_free[w]   = (walk_state_q[w] == WALK_FREE);
      walk_match[w]  = !walk_free[w] && (walk_vpn_q[w] == l2_q.vpn);
      walk_issue[w]  = (walk_state_q[w] == WALK_ISSUE);
      walk_answer[w] = (walk_state_q[w] == WALK_DRAIN) && (walk_next_q[w] != walk_count_q[w]);
      walk_empty[w]  = (walk_state_q[w] == WALK_DRAIN) && (walk_next_q[w] == walk_count_q[w]);
    end
  end

  assign all_walks_free = &walk_free;

  always_comb begin
    l2_merge_found = 1'b0;
    l2_merge_walk = '0;
    l2_new_walk = '0;
    for (int w = WALKS - 1; w >= 0; w--) begin
      if (walk_match[w]) begin
        l2_merge_found = 1'b1;
        l2_merge_walk  = WALK_ID_W'(w);
      end
      if (walk_free[w]) begin
        l2_new_walk = WALK_ID_W'(w);
      end
    end
  end

  // New walks wait while a TLB invalidate drains the outstanding ones
  assign l2_new_found = |walk_free && (inval_state_q == INVAL_IDLE);
  // A miss that finds its walk's waiter list full is answered from the returned walk instead
  assign l2_list_full = (walk_count_q[l2_merge_walk] == WAIT_COUNT_W'(WAITERS));
  assign l2_merge = l2_miss && l2_merge_found && !l2_list_full;
  assign l2_late = l2_miss && l2_merge_found && l2_list_full
                   && (walk_state_q[l2_merge_walk] == WALK_DRAIN) && !drain_found;
  assign l2_start = l2_miss && !l2_merge_found && l2_new_found;
  assign l2_answer = l2_hit && !drain_found;
  assign l2_done = l2_answer || l2_late || l2_merge || l2_start;

  // Walk table
  always_comb begin
    drain_found = 1'b0;
    drain_walk  = '0;
    issue_found = 1'b0;
    issue_walk  = '0;
    for (int w = WALKS - 1; w >= 0; w--) begin
      if (walk_answer[w]) begin
        drain_found = 1'b1;
        drain_walk  = WALK_ID_W'(w);
      end
      if (walk_issue[w]) begin
        issue_found = 1'b1;
        issue_walk  = WALK_ID_W'(w);
      end
    end
  end

  assign drain_id = waiter_q[drain_walk][walk_next_q[drain_walk][WAITER_W-1:0]];
  assign mmu_load = !mmu_req_valid_q || mmu_req_ready;
  assign mmu_rsp_fire = mmu_rsp_valid && mmu_rsp_ready_q;
  assign mmu_rsp_taken = mmu_rsp_fire && (walk_state_q[mmu_rsp_id] == WALK_WAIT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int w = 0; w < WALKS; w++) begin
        walk_state_q[w] <= WALK_FREE;
        walk_count_q[w] <= '0;
        walk_next_q[w]  <= '0;
      end
    end else begin
      for (int w = 0; w < WALKS; w++) begin
        if (walk_empty[w] && !(l2_valid_q && walk_match[w])) begin
          walk_state_q[w] <= WALK_FREE;
        end
        if (l2_start && (l2_new_walk == WALK_ID_W'(w))) begin
          walk_state_q[w] <= WALK_ISSUE;
          walk_count_q[w] <= WAIT_COUNT_W'(1);
          walk_next_q[w]  <= '0;
        end
        if (l2_merge && (l2_merge_walk == WALK_ID_W'(w))) begin
          walk_count_q[w] <= walk_count_q[w] + 1'b1;
        end
        if (mmu_load && issue_found && (issue_walk == WALK_ID_W'(w))) begin
          walk_state_q[w] <= WALK_WAIT;
        end
        if (mmu_rsp_taken && (mmu_rsp_id == WALK_ID_W'(w))) begin
          walk_state_q[w] <= WALK_DRAIN;
        end
        if (drain_found && (drain_walk == WALK_ID_W'(w))) begin
          walk_next_q[w] <= walk_next_q[w] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (l2_start) begin
      walk_vpn_q[l2_new_walk]  <= l2_q.vpn;
      waiter_q[l2_new_walk][0] <= l2_q.id;
    end
    if (l2_merge) begin
      waiter_q[l2_merge_walk][walk_count_q[l2_merge_walk][WAITER_W-1:0]] <= l2_q.id;
    end
    if (mmu_rsp_taken) begin
      walk_ppn_q[mmu_rsp_id]   <= mmu_rsp_ppn;
      walk_big_q[mmu_rsp_id]   <= mmu_rsp_page_size;
      walk_fault_q[mmu_rsp_id] <= (mmu_rsp_fault != 2'd0);
    end
  end

  // MMU port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mmu_req_valid_q <= 1'b0;
      mmu_req_id_q <= '0;
      mmu_req_vpn_q <= '0;
      mmu_rsp_ready_q <= 1'b0;
    end else begin
      mmu_rsp_ready_q <= 1'b1;
      if (mmu_load) begin
        mmu_req_valid_q <= issue_found;
        if (issue_found) begin
          mmu_req_id_q  <= issue_walk;
          mmu_req_vpn_q <= walk_vpn_q[issue_walk];
        end
      end
    end
  end

  assign mmu_req_valid = mmu_req_valid_q;
  assign mmu_req_id = mmu_req_id_q;
  assign mmu_req_vpn = mmu_req_vpn_q;
  assign mmu_rsp_ready = mmu_rsp_ready_q;

  // Entry fill in round-robin order; faults are never stored
  assign fill = mmu_rsp_taken && (mmu_rsp_fault == 2'd0);

  always_comb begin
    fill_onehot = '0;
    if (fill) begin
      fill_onehot[replace_q] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      replace_q <= '0;
    end else begin
      if (l2_parity_error) begin
        entry_valid_q[l2_first] <= 1'b0;
      end
      if (fill) begin
        entry_valid_q[replace_q] <= 1'b1;
        replace_q <= replace_q + 1'b1;
      end
      if (inval_clear) begin
        entry_valid_q <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill) begin
      entry_q[replace_q] <= {walk_vpn_q[mmu_rsp_id], mmu_rsp_ppn, mmu_rsp_page_size};
      entry_parity_q[replace_q] <= ^{walk_vpn_q[mmu_rsp_id], mmu_rsp_ppn, mmu_rsp_page_size};
    end
  end

  // Responses: waiters of a returned walk first, then hits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_id_q <= '0;
      rsp_ppn_q <= '0;
      rsp_fault_q <= 1'b0;
    end else begin
      rsp_valid_q <= drain_found || l2_answer || l2_late;
      if (drain_found) begin
        rsp_id_q <= drain_id;
        rsp_ppn_q <= page_ppn(
            walk_ppn_q[drain_walk], walk_big_q[drain_walk], walk_vpn_q[drain_walk][LARGE_PAGE_W-1:0]
        );
        rsp_fault_q <= walk_fault_q[drain_walk];
      end else if (l2_late) begin
        rsp_id_q <= l2_q.id;
        rsp_ppn_q <= page_ppn(
            walk_ppn_q[l2_merge_walk],
            walk_big_q[l2_merge_walk],
            walk_vpn_q[l2_merge_walk][LARGE_PAGE_W-1:0]
        );
        rsp_fault_q <= walk_fault_q[l2_merge_walk];
      end else if (l2_answer) begin
        rsp_id_q <= l2_q.id;
        rsp_ppn_q <= page_ppn(l2_entry.ppn, l2_entry.big_page, l2_q.vpn[LARGE_PAGE_W-1:0]);
        rsp_fault_q <= 1'b0;
      end
    end
  end

  assign xlate.rsp_valid = rsp_valid_q;
  assign xlate.rsp_id = rsp_id_q;
  assign xlate.rsp_ppn = rsp_ppn_q;
  assign xlate.rsp_fault = rsp_fault_q;

  // Invalidate: stop new walks, let the outstanding ones return and drain, then clear
  assign inval_clear = (inval_state_q == INVAL_DRAIN) && all_walks_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inval_state_q  <= INVAL_IDLE;
      inval_done_q   <= 1'b0;
      parity_event_q <= 1'b0;
      fault_event_q  <= 1'b0;
    end else begin
      inval_done_q   <= inval_clear;
      parity_event_q <= l2_parity_error;
      fault_event_q  <= mmu_rsp_taken && (mmu_rsp_fault != 2'd0);
      unique case (inval_state_q)
        INVAL_IDLE: begin
          if (ctrl.tlb_inval_req) begin
            inval_state_q <= INVAL_DRAIN;
          end
        end
        INVAL_DRAIN: begin
          if (inval_clear) begin
            inval_state_q <= INVAL_DONE;
          end
        end
        INVAL_DONE: begin
          if (!ctrl.tlb_inval_req) begin
            inval_state_q <= INVAL_IDLE;
          end
        end
        default: inval_state_q <= INVAL_IDLE;
      endcase
    end
  end

  assign inval_done = inval_done_q;

  always_comb begin
    err_event = '0;
    err_event[CNT_TLB_PARITY] = EVENT_W'(parity_event_q);
    err_event[CNT_XLATE_FAULT] = EVENT_W'(fault_event_q);
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The second-level entry's tag is compared before it is read out
  logic unused_vpn;
  assign unused_vpn = ^l2_entry.vpn;
  /* verilator lint_on UNUSEDSIGNAL */
endmodule
