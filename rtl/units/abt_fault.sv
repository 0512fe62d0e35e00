// Fault manager. Records from the units and from translation faults go into a
// 64-entry queue that software reads through the registers. A translation
// fault parks its warp in one of 16 park slots when one is free, and the FE
// holds the warp until software replays or cancels it. A command is passed on
// only once the warp has no beat in flight.
module abt_fault
  import abt_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
           abt_warp_if.fault   warp,
           abt_stream_if.sink  fe_rec,
           abt_stream_if.sink  dsc_rec,
           abt_stream_if.sink  miss_rec,
           abt_stream_if.sink  data_rec,
           abt_faultq_if.fault faultq,
    output err_count_t         err_event
);

  localparam int unsigned QUEUE_PTR_W = $clog2(FAULTQ_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = QUEUE_PTR_W + 1;
  localparam int unsigned RECORD_W = $bits(fault_rec_t);

  // Park slots
  logic      [ PARK_SLOTS-1:0]                  park_valid;
  logic      [ PARK_SLOTS-1:0][WARP_SLOT_W-1:0] park_warp_slot;
  logic      [ PARK_SLOTS-1:0][  WARP_ID_W-1:0] park_warp_id;
  logic      [ PARK_SLOTS-1:0][     BEAT_W-1:0] park_beat;
  logic      [ PARK_SLOTS-1:0][       VA_W-1:0] park_va;
  logic      [ PARK_SLOTS-1:0]                  park_cmd_pending;
  park_cmd_e [ PARK_SLOTS-1:0]                  park_cmd;
  logic      [ WARP_SLOTS-1:0]                  parked;

  logic                                         park_free_any;
  logic      [PARK_SLOT_W-1:0]                  park_free;
  logic                                         park_now;

  always_comb begin
    park_free = '0;
    for (int slot = PARK_SLOTS - 1; slot >= 0; slot--) begin
      if (!park_valid[slot]) begin
        park_free = PARK_SLOT_W'(slot);
      end
    end
  end

  assign park_free_any = (park_valid != '1);
  assign park_now = warp.fault_valid && park_free_any;
  assign warp.fault_parked = park_now;
  assign warp.fault_park_slot = park_free;
  assign warp.parked = parked;

  // Software commands
  logic                   cmd_accept;
  logic [ PARK_SLOTS-1:0] cmd_ready;
  logic                   cmd_run;
  logic [PARK_SLOT_W-1:0] cmd_run_slot;

  assign cmd_accept = faultq.cmd_valid && park_valid[faultq.cmd_park_slot]
                      && !park_cmd_pending[faultq.cmd_park_slot]
                      && ((faultq.cmd == PARK_CMD_REPLAY) || (faultq.cmd == PARK_CMD_CANCEL));

  for (genvar slot = 0; slot < PARK_SLOTS; slot++) begin : g_cmd
    assign cmd_ready[slot] = park_cmd_pending[slot] && warp.idle[park_warp_slot[slot]];
  end

  always_comb begin
    cmd_run_slot = '0;
    for (int slot = PARK_SLOTS - 1; slot >= 0; slot--) begin
      if (cmd_ready[slot]) begin
        cmd_run_slot = PARK_SLOT_W'(slot);
      end
    end
  end

  assign cmd_run = (cmd_ready != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      park_valid <= '0;
      park_cmd_pending <= '0;
      parked <= '0;
      warp.hold_valid <= 1'b0;
      warp.cmd_valid <= 1'b0;
      warp.cmd <= PARK_CMD_NONE;
    end else begin
      warp.hold_valid <= park_now;
      warp.cmd_valid <= cmd_run;
      warp.cmd <= cmd_run ? park_cmd[cmd_run_slot] : PARK_CMD_NONE;

      if (park_now) begin
        park_valid[park_free] <= 1'b1;
        parked[warp.fault_id.tag.slot] <= 1'b1;
      end
      if (cmd_accept) begin
        park_cmd_pending[faultq.cmd_park_slot] <= 1'b1;
      end
      if (cmd_run) begin
        park_valid[cmd_run_slot] <= 1'b0;
        park_cmd_pending[cmd_run_slot] <= 1'b0;
        parked[park_warp_slot[cmd_run_slot]] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (park_now) begin
      park_warp_slot[park_free] <= warp.fault_id.tag.slot;
      park_warp_id[park_free] <= warp.fault_id.warp_id;
      park_beat[park_free] <= warp.fault_id.tag.beat;
      park_va[park_free] <= warp.fault_va;
      warp.hold_slot <= warp.fault_id.tag.slot;
      warp.hold_beat <= warp.fault_id.tag.beat;
    end
    if (cmd_accept) begin
      park_cmd[faultq.cmd_park_slot] <= faultq.cmd;
    end
    if (cmd_run) begin
      warp.cmd_slot <= park_warp_slot[cmd_run_slot];
    end
  end

  assign faultq.park_valid = park_valid;
  assign faultq.park_warp_slot = park_warp_slot;
  assign faultq.park_warp_id = park_warp_id;
  assign faultq.park_beat = park_beat;
  assign faultq.park_va = park_va;

  // Record arbitration
  // Translation faults come first because they cannot wait, then the units
  // in a fixed order; a source's ready drops only while a higher one is valid
  fault_rec_t xlate_record;
  fault_rec_t record;
  logic       record_valid;

  always_comb begin
    xlate_record = '0;
    xlate_record.kind = FAULT_XLATE;
    xlate_record.id = warp.fault_id;
    xlate_record.status = STATUS_XLATE_FAULT;
    xlate_record.parked = park_now;
    xlate_record.park_slot = park_now ? park_free : '0;
    xlate_record.address = warp.fault_va;
  end

  assign fe_rec.ready   = !warp.fault_valid;
  assign dsc_rec.ready  = !warp.fault_valid && !fe_rec.valid;
  assign miss_rec.ready = !warp.fault_valid && !fe_rec.valid && !dsc_rec.valid;
  assign data_rec.ready = !warp.fault_valid && !fe_rec.valid && !dsc_rec.valid && !miss_rec.valid;

  always_comb begin
    record_valid = 1'b1;
    if (warp.fault_valid) begin
      record = xlate_record;
    end else if (fe_rec.valid) begin
      record = fe_rec.data;
    end else if (dsc_rec.valid) begin
      record = dsc_rec.data;
    end else if (miss_rec.valid) begin
      record = miss_rec.data;
    end else begin
      record = data_rec.data;
      record_valid = data_rec.valid;
    end
  end

  // Fault queue
  // The oldest record sits in a head register so that the registers can read
  // it at any time. The rest wait in a RAM, and a pop reads the next one,
  // which is shown straight from the RAM output for one cycle and then copied.
  logic                           head_reg_valid;
  fault_rec_t                     head_reg;
  logic                           refill;
  logic                           head_valid;
  fault_rec_t                     head;
  logic       [  QUEUE_PTR_W-1:0] ram_write_ptr;
  logic       [  QUEUE_PTR_W-1:0] ram_read_ptr;
  logic       [QUEUE_COUNT_W-1:0] ram_count;
  logic       [QUEUE_COUNT_W-1:0] count;
  logic       [     RECORD_W-1:0] ram_rdata;
  logic                           pop;
  logic                           ram_read;
  logic                           head_empties;
  logic                           push;
  logic                           push_head;
  logic                           push_ram;
  logic                           overflow;
  logic                           record_drop;

  assign head_valid = head_reg_valid || refill;
  assign head = refill ? fault_rec_t'(ram_rdata) : head_reg;
  assign count = QUEUE_COUNT_W'(head_valid) + ram_count;

  assign pop = faultq.pop && head_valid;
  assign ram_read = pop && (ram_count != '0);
  assign head_empties = !head_valid || (pop && (ram_count == '0));
  assign push = record_valid && ((count != QUEUE_COUNT_W'(FAULTQ_DEPTH)) || pop);
  assign push_head = push && head_empties;
  assign push_ram = push && !head_empties;
  assign record_drop = record_valid && !push;

  abt_ram_1r1w #(
      .DEPTH(FAULTQ_DEPTH),
      .WIDTH(RECORD_W)
  ) u_queue_ram (
      .clk  (clk),
      .read (ram_read),
      .raddr(ram_read_ptr),
      .rdata(ram_rdata),
      .write(push_ram),
      .waddr(ram_write_ptr),
      .wdata(record)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_reg_valid <= 1'b0;
      refill <= 1'b0;
      ram_write_ptr <= '0;
      ram_read_ptr <= '0;
      ram_count <= '0;
      overflow <= 1'b0;
    end else begin
      refill <= ram_read;
      if (push_head) begin
        head_reg_valid <= 1'b1;
      end else if (ram_read) begin
        head_reg_valid <= 1'b0;
      end else if (pop) begin
        head_reg_valid <= 1'b0;
      end else if (refill) begin
        head_reg_valid <= 1'b1;
      end
      if (push_ram) begin
        ram_write_ptr <= ram_write_ptr + 1'b1;
      end
      if (ram_read) begin
        ram_read_ptr <= ram_read_ptr + 1'b1;
      end
      ram_count <= ram_count + QUEUE_COUNT_W'(push_ram) - QUEUE_COUNT_W'(ram_read);
      if (record_drop) begin
        overflow <= 1'b1;
      end else if (faultq.clear_overflow) begin
        overflow <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_head) begin
      head_reg <= record;
    end else if (refill && !pop) begin
      head_reg <= fault_rec_t'(ram_rdata);
    end
  end

  assign faultq.head_valid = head_valid;
  assign faultq.head = head_valid ? head : '0;
  assign faultq.count = count;
  assign faultq.overflow = overflow;

  // Events. DESC_ERROR counts result beats sent, so a beat dropped behind a park
  // is not counted. Its flag is a flop in RET set with res_valid, and it goes to
  // the counter unregistered, so the count lands in the cycle of the beat.
  logic overflow_event_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow_event_q <= 1'b0;
    end else begin
      overflow_event_q <= record_drop;
    end
  end

  always_comb begin
    err_event = '0;
    err_event[CNT_FAULTQ_OVERFLOW] = EVENT_W'(overflow_event_q);
    err_event[CNT_DESC_ERROR] = EVENT_W'(warp.done_desc_error);
  end

endmodule
