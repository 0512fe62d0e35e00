// APB register block. It holds the configuration, runs the cache and TLB
// invalidates, shows the fault queue head and the park slots, passes park
// commands on, and counts error and performance events. Every access completes
// without wait states.
module abt_regs
  import abt_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                psel,
    input  logic                                penable,
    input  logic                                pwrite,
    input  logic              [           11:0] paddr,
    input  logic              [           31:0] pwdata,
    output logic              [           31:0] prdata,
    output logic                                pready,
    output logic                                pslverr,
    output logic                                irq,
           abt_ctrl_if.regs                     ctrl,
           abt_faultq_if.regs                   faultq,
    input  logic                                quiet,
    input  logic                                tlb_inval_done,
    input  err_count_t        [EVENT_UNITS-1:0] err_event,
    input  perf_count_t       [ PERF_UNITS-1:0] perf_event
);

  localparam int unsigned INVAL_TEXEL = 0;
  localparam int unsigned INVAL_DESC = 1;
  localparam int unsigned INVAL_TLB = 2;
  localparam int unsigned IRQ_FAULTQ = 0;
  localparam int unsigned IRQ_COUNTER = 1;
  localparam int unsigned POP_HEAD = 0;
  localparam int unsigned POP_CLEAR_OVERFLOW = 1;
  localparam int unsigned BASE_LO_SHIFT = 6;
  localparam logic [11:0] PARK_END = REG_PARK_BASE + 12'(16 * PARK_SLOTS);
  localparam logic [11:0] COUNTER_END = REG_COUNTER_BASE + 12'(4 * ERR_COUNTERS);
  localparam logic [11:0] PERF_END = REG_PERF_BASE + 12'(4 * PERF_COUNTERS);
  localparam logic [31:0] COUNTER_MAX = '1;

  // Access decode
  /* verilator lint_off UNUSEDSIGNAL */
  // Byte lanes are ignored, every register is a whole word
  logic [ 1:0] byte_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [11:0] address;
  logic        access;
  logic        write;
  logic        read;
  logic        mapped;
  logic [31:0] read_data;

  assign byte_offset = paddr[1:0];
  assign address = {paddr[11:2], 2'b00};
  assign access = psel && penable && pready;
  assign write = access && pwrite;
  assign read = psel && !pwrite && pready;

  // pready comes out of reset one edge after rst_n is sampled high
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pready <= 1'b0;
    end else begin
      pready <= 1'b1;
    end
  end

  logic write_ctrl;
  logic write_desc_base_lo;
  logic write_desc_base_hi;
  logic write_desc_count;
  logic write_samp_base_lo;
  logic write_samp_base_hi;
  logic write_samp_count;
  logic write_invalidate;
  logic write_irq_enable;
  logic write_irq_clear;
  logic write_pop;
  logic write_park_cmd;
  logic write_counter_irq_enable;
  logic [ERR_COUNTERS-1:0] write_counter;
  logic [PERF_COUNTERS-1:0] write_perf;

  assign write_ctrl = write && (address == REG_CTRL);
  assign write_desc_base_lo = write && (address == REG_DESC_BASE_LO);
  assign write_desc_base_hi = write && (address == REG_DESC_BASE_HI);
  assign write_desc_count = write && (address == REG_DESC_COUNT);
  assign write_samp_base_lo = write && (address == REG_SAMP_BASE_LO);
  assign write_samp_base_hi = write && (address == REG_SAMP_BASE_HI);
  assign write_samp_count = write && (address == REG_SAMP_COUNT);
  assign write_invalidate = write && (address == REG_INVALIDATE);
  assign write_irq_enable = write && (address == REG_IRQ_ENABLE);
  assign write_irq_clear = write && (address == REG_IRQ_CLEAR);
  assign write_pop = write && (address == REG_FAULTQ_POP);
  assign write_park_cmd = write && (address == REG_PARK_CMD);
  assign write_counter_irq_enable = write && (address == REG_COUNTER_IRQ_ENABLE);

  for (genvar index = 0; index < ERR_COUNTERS; index++) begin : g_counter_write
    assign write_counter[index] = write && (address == REG_COUNTER_BASE + 12'(4 * index));
  end

  for (genvar index = 0; index < PERF_COUNTERS; index++) begin : g_perf_write
    assign write_perf[index] = write && (address == REG_PERF_BASE + 12'(4 * index));
  end

  // Configuration
  logic                    enable;
  logic [        PA_W-1:0] desc_base;
  logic [  DESC_INDEX_W:0] desc_count;
  logic [        PA_W-1:0] samp_base;
  logic [  SAMP_INDEX_W:0] samp_count;
  logic [             1:0] irq_enable;
  logic [ERR_COUNTERS-1:0] counter_irq_enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable <= 1'b0;
      desc_base <= '0;
      desc_count <= '0;
      samp_base <= '0;
      samp_count <= '0;
      irq_enable <= '0;
      counter_irq_enable <= '0;
    end else begin
      if (write_ctrl) begin
        enable <= pwdata[0];
      end
      if (write_desc_base_lo) begin
        desc_base[31:BASE_LO_SHIFT] <= pwdata[31:BASE_LO_SHIFT];
      end
      if (write_desc_base_hi) begin
        desc_base[PA_W-1:32] <= pwdata[PA_W-33:0];
      end
      if (write_desc_count) begin
        desc_count <= pwdata[DESC_INDEX_W:0];
      end
      if (write_samp_base_lo) begin
        samp_base[31:BASE_LO_SHIFT] <= pwdata[31:BASE_LO_SHIFT];
      end
      if (write_samp_base_hi) begin
        samp_base[PA_W-1:32] <= pwdata[PA_W-33:0];
      end
      if (write_samp_count) begin
        samp_count <= pwdata[SAMP_INDEX_W:0];
      end
      if (write_irq_enable) begin
        irq_enable <= pwdata[1:0];
      end
      if (write_counter_irq_enable) begin
        counter_irq_enable <= pwdata[ERR_COUNTERS-1:0];
      end
    end
  end

  assign ctrl.cfg.enable = enable;
  assign ctrl.cfg.desc_base = desc_base;
  assign ctrl.cfg.desc_count = desc_count;
  assign ctrl.cfg.samp_base = samp_base;
  assign ctrl.cfg.samp_count = samp_count;

  // Invalidates
  // A descriptor invalidate waits for quiet one cycle after its pending bit is
  // set, so the FE has stopped issue by the time quiet is seen. The texel
  // invalidate neither waits nor gets a go, because the tag stage finds its own
  // clear point.
  // Each bit stays set until the unit answers that its cache is clear.
  logic texel_pending;
  logic desc_pending;
  logic tlb_pending;
  logic desc_go;
  logic desc_started;
  logic tlb_request;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      texel_pending <= 1'b0;
      desc_pending <= 1'b0;
      tlb_pending <= 1'b0;
      desc_go <= 1'b0;
      desc_started <= 1'b0;
      tlb_request <= 1'b0;
    end else begin
      desc_go <= desc_pending && !desc_started && quiet;
      tlb_request <= write_invalidate && pwdata[INVAL_TLB] && !tlb_pending;

      if (ctrl.texel_inval_done) begin
        texel_pending <= 1'b0;
      end else if (write_invalidate && pwdata[INVAL_TEXEL]) begin
        texel_pending <= 1'b1;
      end

      if (ctrl.desc_inval_done) begin
        desc_pending <= 1'b0;
        desc_started <= 1'b0;
      end else if (desc_pending && quiet) begin
        desc_started <= 1'b1;
      end else if (write_invalidate && pwdata[INVAL_DESC]) begin
        desc_pending <= 1'b1;
      end

      if (tlb_pending && tlb_inval_done) begin
        tlb_pending <= 1'b0;
      end else if (write_invalidate && pwdata[INVAL_TLB]) begin
        tlb_pending <= 1'b1;
      end
    end
  end

  assign ctrl.texel_inval_pending = texel_pending;
  assign ctrl.desc_inval_pending = desc_pending;
  assign ctrl.desc_inval_go = desc_go;
  assign ctrl.tlb_inval_req = tlb_request;

  // Fault queue and park commands take effect at the access edge
  assign faultq.pop = write_pop && pwdata[POP_HEAD];
  assign faultq.clear_overflow = write_pop && pwdata[POP_CLEAR_OVERFLOW];
  assign faultq.cmd_valid = write_park_cmd;
  assign faultq.cmd = park_cmd_e'(pwdata[5:4]);
  assign faultq.cmd_park_slot = pwdata[PARK_SLOT_W-1:0];

  // Error counters saturate, performance counters wrap; a write clears the
  // counter and the events of the same cycle are counted from zero, except that
  // PERF_CYCLES reads zero after its write
  logic [ ERR_COUNTERS-1:0][           31:0] counter;
  logic [PERF_COUNTERS-1:0][           31:0] perf;
  logic                                      counter_changed;
  logic                                      counter_hit;

  // Events of every unit added per counter
  logic [ ERR_COUNTERS-1:0][EVENT_SUM_W-1:0] err_sum;
  logic [PERF_COUNTERS-1:0][EVENT_SUM_W-1:0] perf_sum;

  always_comb begin
    err_sum = '0;
    for (int index = 0; index < ERR_COUNTERS; index++) begin
      for (int source = 0; source < EVENT_UNITS; source++) begin
        err_sum[index] = err_sum[index] + EVENT_SUM_W'(err_event[source][index]);
      end
    end
    perf_sum = '0;
    for (int index = 0; index < PERF_COUNTERS; index++) begin
      for (int source = 0; source < PERF_UNITS; source++) begin
        perf_sum[index] = perf_sum[index] + EVENT_SUM_W'(perf_event[source][index]);
      end
    end
    perf_sum[PERF_CYCLES] = EVENT_SUM_W'(1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counter <= '0;
    end else begin
      for (int index = 0; index < ERR_COUNTERS; index++) begin
        if (write_counter[index]) begin
          counter[index] <= 32'(err_sum[index]);
        end else if (counter[index] > COUNTER_MAX - 32'(err_sum[index])) begin
          counter[index] <= COUNTER_MAX;
        end else begin
          counter[index] <= counter[index] + 32'(err_sum[index]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      perf <= '0;
    end else begin
      for (int index = 0; index < PERF_COUNTERS; index++) begin
        if (write_perf[index]) begin
          perf[index] <= (index == PERF_CYCLES) ? '0 : 32'(perf_sum[index]);
        end else begin
          perf[index] <= perf[index] + 32'(perf_sum[index]);
        end
      end
    end
  end

  always_comb begin
    counter_hit = 1'b0;
    for (int index = 0; index < ERR_COUNTERS; index++) begin
      counter_hit |= (err_sum[index] != '0) && counter_irq_enable[index];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counter_changed <= 1'b0;
    end else if (counter_hit) begin
      counter_changed <= 1'b1;
    end else if (write_irq_clear && pwdata[IRQ_COUNTER]) begin
      counter_changed <= 1'b0;
    end
  end

  // Interrupt
  logic [1:0] irq_status;

  assign irq_status[IRQ_FAULTQ] = faultq.count != '0;
  assign irq_status[IRQ_COUNTER] = counter_changed;
  assign irq = (irq_status & irq_enable) != '0;

  // Read data
  logic [31:0] head0;
  logic [31:0] status;

  always_comb begin
    head0 = '0;
    if (faultq.head_valid) begin
      head0[2:0] = faultq.head.kind;
      head0[7:3] = faultq.head.id.tag.slot;
      head0[10:8] = faultq.head.id.tag.beat;
      head0[16:11] = faultq.head.id.warp_id;
      head0[19:17] = faultq.head.status;
      head0[23:20] = faultq.head.park_slot;
      head0[24] = faultq.head.parked;
      head0[31] = 1'b1;
    end
  end

  always_comb begin
    status = '0;
    status[0] = ctrl.warps_idle && quiet && !ctrl.desc_busy;
    status[1] = faultq.count != '0;
    status[2] = faultq.overflow;
    status[3] = texel_pending || desc_pending || tlb_pending;
  end

  always_comb begin
    read_data = '0;
    mapped = 1'b1;
    if (address >= REG_PARK_BASE && address < PARK_END) begin
      // Park slot k: info, address low, address high, then a hole. A free slot's fields
      // are not reset, so its registers are masked to zero.
      case (address[3:2])
        2'd0: begin
          read_data[4:0] = faultq.park_warp_slot[address[7:4]];
          read_data[10:5] = faultq.park_warp_id[address[7:4]];
          read_data[13:11] = faultq.park_beat[address[7:4]];
          read_data[31] = faultq.park_valid[address[7:4]];
        end
        2'd1: read_data = faultq.park_va[address[7:4]][31:0];
        2'd2: read_data[VA_W-33:0] = faultq.park_va[address[7:4]][VA_W-1:32];
        default: mapped = 1'b0;
      endcase
      if (!faultq.park_valid[address[7:4]]) begin
        read_data = '0;
      end
    end else if (address >= REG_COUNTER_BASE && address < COUNTER_END) begin
      read_data = counter[address[5:2]];
    end else if (address >= REG_PERF_BASE && address < PERF_END) begin
      read_data = perf[address[4:2]];
    end else begin
      case (address)
        REG_ID: read_data = BLOCK_ID;
        REG_CTRL: read_data[0] = enable;
        REG_STATUS: read_data = status;
        REG_DESC_BASE_LO: read_data[31:BASE_LO_SHIFT] = desc_base[31:BASE_LO_SHIFT];
        REG_DESC_BASE_HI: read_data[PA_W-33:0] = desc_base[PA_W-1:32];
        REG_DESC_COUNT: read_data[DESC_INDEX_W:0] = desc_count;
        REG_SAMP_BASE_LO: read_data[31:BASE_LO_SHIFT] = samp_base[31:BASE_LO_SHIFT];
        REG_SAMP_BASE_HI: read_data[PA_W-33:0] = samp_base[PA_W-1:32];
        REG_SAMP_COUNT: read_data[SAMP_INDEX_W:0] = samp_count;
        REG_INVALIDATE: read_data[2:0] = {tlb_pending, desc_pending, texel_pending};
        REG_IRQ_STATUS: read_data[1:0] = irq_status;
        REG_IRQ_ENABLE: read_data[1:0] = irq_enable;
        REG_IRQ_CLEAR: read_data = '0;
        REG_FAULTQ_STATUS: begin
          read_data[6:0] = faultq.count;
          read_data[8]   = faultq.overflow;
        end
        REG_FAULTQ_POP: read_data = '0;
        REG_FAULTQ_HEAD0: read_data = head0;
        REG_FAULTQ_HEAD1: read_data = faultq.head_valid ? faultq.head.address[31:0] : '0;
        REG_FAULTQ_HEAD2: begin
          if (faultq.head_valid) begin
            read_data[VA_W-33:0] = faultq.head.address[VA_W-1:32];
            read_data[31:16] = faultq.head.id.desc_index;
          end
        end
        REG_PARK_CMD: read_data = '0;
        REG_PARK_VALID: read_data[PARK_SLOTS-1:0] = faultq.park_valid;
        REG_COUNTER_IRQ_ENABLE: read_data[ERR_COUNTERS-1:0] = counter_irq_enable;
        default: mapped = 1'b0;
      endcase
    end
  end

  assign prdata  = read ? read_data : '0;
  assign pslverr = access && !mapped;

endmodule
