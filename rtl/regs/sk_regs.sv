// APB register bank

module sk_regs
  import sk_pkg::*;
#(
    parameter int LANES = 512,
    parameter int MAX_HEAD_DIM = 256,
    parameter int MAX_BURSTS = 8,
    parameter int BTC_ENTRIES = 256
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            apb_psel,
    input  logic                            apb_penable,
    input  logic                            apb_pwrite,
    input  logic           [APB_ADDR_W-1:0] apb_paddr,
    input  logic           [APB_DATA_W-1:0] apb_pwdata,
    input  logic           [           3:0] apb_pstrb,
    input  logic           [           2:0] apb_pprot,
    output logic           [APB_DATA_W-1:0] apb_prdata,
    output logic                            apb_pready,
    output logic                            apb_pslverr,
           sk_cfg_if.regs                   cfg,
           sk_stat_if.regs                  stat,
    output logic                            irq
);

  localparam logic [APB_DATA_W-1:0] Params = {
    4'd0,
    4'($clog2(BTC_ENTRIES)),
    4'd0,
    4'(MAX_BURSTS),
    4'd0,
    4'($clog2(MAX_HEAD_DIM)),
    4'd0,
    4'($clog2(LANES))
  };
  localparam int IrqBits = IRQ_DRAINED_LSB + QUEUES;
  localparam logic [4:0] SizeReset = 5'd4;
  localparam logic [5:0] FrameShiftReset = 6'd13;
  localparam int CtrlPause = 0;
  localparam int CtrlDrain = 1;
  localparam int CtrlAbort = 2;

  // Entry count codes 0 and above 16 act as 1 and 16
  function automatic logic [4:0] size_code(input logic [4:0] written);
    if (written == '0) begin
      return 5'd1;
    end else if (written > 5'd16) begin
      return 5'd16;
    end
    return written;
  endfunction

  function automatic logic [RING_INDEX_W-1:0] index_mask(input logic [4:0] size_log2);
    return RING_INDEX_W'((17'd1 << size_log2) - 1'b1);
  endfunction

  // APB access phase
  logic                                            access;
  logic                                            unused_prot;
  logic                                            write_enable;
  logic       [  APB_DATA_W-1:0]                   byte_mask;
  logic       [  APB_DATA_W-1:0]                   keep_mask;
  logic       [  APB_DATA_W-1:0]                   write_bits;
  logic                                            aligned;
  logic                                            global_select;
  logic                                            ring_select;
  logic                                            cring_select;
  logic                                            counter_select;
  logic                                            slot_select;
  logic       [     QUEUE_W-1:0]                   ring_number;
  logic       [      SLOT_W-1:0]                   slot_number;
  logic       [             4:0]                   ring_offset;

  // Global registers
  logic                                            enable;
  logic       [      ADDR_W-1:6]                   kv_base;
  logic       [             5:0]                   frame_shift;
  logic       [     IrqBits-1:0]                   irq_status;
  logic       [     IrqBits-1:0]                   irq_status_next;
  logic       [     IrqBits-1:0]                   irq_enable;
  logic       [     IrqBits-1:0]                   irq_enable_next;
  sk_status_e                                      err_status;
  logic       [       TAG_W-1:0]                   err_tag;
  logic       [RING_INDEX_W-1:0]                   err_index;
  logic       [     QUEUE_W-1:0]                   err_queue;
  sk_status_e                                      err_lost_status;
  logic       [RING_INDEX_W-1:0]                   err_slot;

  // Ring registers
  logic       [      QUEUES-1:0][      ADDR_W-1:6] ring_base;
  logic       [      QUEUES-1:0][             4:0] ring_size;
  logic       [      QUEUES-1:0][             4:0] ring_size_code;
  logic       [      QUEUES-1:0][RING_INDEX_W-1:0] ring_tail;
  logic       [      QUEUES-1:0][             7:0] ring_weight;
  logic       [      QUEUES-1:0]                   ring_pause;
  logic       [      QUEUES-1:0]                   ring_empty;
  logic       [      QUEUES-1:0]                   ring_draining;
  logic       [      QUEUES-1:0]                   drain_request;
  logic       [      QUEUES-1:0]                   abort_request;

  // Completion ring registers
  logic       [      ADDR_W-1:6]                   cring_base;
  logic       [             4:0]                   cring_size;
  logic       [             4:0]                   cring_size_code;
  logic       [RING_INDEX_W-1:0]                   cring_head;

  // Read path
  logic                                            hit;
  logic       [  APB_DATA_W-1:0]                   read_data;
  logic       [       SLOTS-1:0]                   slot_hit;
  logic       [       SLOTS-1:0][  APB_DATA_W-1:0] slot_read_data;
  logic                                            counter_hit;
  logic       [  APB_DATA_W-1:0]                   counter_read_data;

  assign access = apb_psel && apb_penable && !apb_pready;
  assign unused_prot = ^apb_pprot;
  assign write_enable = access && apb_pwrite;

  // Byte lanes of a write
  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      byte_mask[8*lane+:8] = {8{apb_pstrb[lane]}};
    end
  end

  assign keep_mask = ~byte_mask;
  assign write_bits = apb_pwdata & byte_mask;

  // Decode regions
  assign aligned = apb_paddr[1:0] == 2'b00;
  assign global_select = aligned && apb_paddr[11:8] == 4'h0;
  assign ring_select = aligned && apb_paddr[11:7] == REG_RING_BASE[11:7];
  assign cring_select = aligned && apb_paddr[11:5] == REG_CRING_BASE_LO[11:5];
  assign counter_select = aligned && apb_paddr[11:6] == REG_COUNTER_BASE[11:6];
  assign slot_select = aligned && apb_paddr[11:9] == REG_SLOT_BASE[11:9];
  assign ring_number = apb_paddr[6:5];
  assign ring_offset = apb_paddr[4:0];
  assign slot_number = apb_paddr[8:6];

  // Global writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable <= 1'b0;
      kv_base <= '0;
      frame_shift <= FrameShiftReset;
    end else if (write_enable && global_select) begin
      case (apb_paddr)
        REG_CTRL: begin
          if (apb_pstrb[0]) begin
            enable <= apb_pwdata[0];
          end
        end
        REG_KV_BASE_LO: begin
          kv_base[31:6] <= (kv_base[31:6] & keep_mask[31:6]) | write_bits[31:6];
        end
        REG_KV_BASE_HI: begin
          kv_base[63:32] <= (kv_base[63:32] & keep_mask) | write_bits;
        end
        REG_FRAME_SHIFT: begin
          if (apb_pstrb[0]) begin
            frame_shift <= apb_pwdata[5:0];
          end
        end
        default: ;
      endcase
    end
  end

  // Interrupt status: a new event wins over a clear in the same cycle
  always_comb begin
    irq_status_next = irq_status;
    irq_enable_next = irq_enable;
    if (write_enable && global_select && apb_pstrb[0]) begin
      if (apb_paddr == REG_IRQ_STATUS) begin
        irq_status_next = irq_status & ~apb_pwdata[IrqBits-1:0];
      end
      if (apb_paddr == REG_IRQ_ENABLE) begin
        irq_enable_next = apb_pwdata[IrqBits-1:0];
      end
    end
    irq_status_next[IRQ_COMPLETION] = irq_status_next[IRQ_COMPLETION] || stat.record_written;
    irq_status_next[IRQ_ERROR] = irq_status_next[IRQ_ERROR] || stat.job_failed;
    irq_status_next[IRQ_DRAINED_LSB+:QUEUES] =
        irq_status_next[IRQ_DRAINED_LSB+:QUEUES] | stat.ring_drained;
    irq_status_next[IRQ_DRAINED_LSB-1:IRQ_ERROR+1] = '0;
    irq_enable_next[IRQ_DRAINED_LSB-1:IRQ_ERROR+1] = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      irq <= 1'b0;
    end else begin
      irq_status <= irq_status_next;
      irq_enable <= irq_enable_next;
      irq <= |(irq_status_next & irq_enable_next);
    end
  end

  // Last failed record
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_status <= ST_SUCCESS;
      err_tag <= '0;
      err_index <= '0;
      err_queue <= '0;
      err_lost_status <= ST_SUCCESS;
    end else if (stat.job_failed) begin
      err_status <= stat.fail_status;
      err_tag <= stat.fail_tag;
      err_index <= stat.fail_index;
      err_queue <= stat.fail_queue;
      err_lost_status <= stat.lost_status;
    end
  end

  // Slot of the last lost record
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_slot <= '0;
    end else if (stat.record_lost) begin
      err_slot <= stat.lost_slot;
    end
  end

  // Descriptor rings
  for (genvar q = 0; q < QUEUES; q++) begin : g_ring
    logic ring_write;

    assign ring_write = write_enable && ring_select && ring_number == QUEUE_W'(q);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ring_base[q] <= '0;
        ring_size[q] <= SizeReset;
        ring_size_code[q] <= SizeReset;
        ring_tail[q] <= '0;
        ring_weight[q] <= 8'd1;
      end else if (ring_write) begin
        case (ring_offset)
          RING_BASE_LO: begin
            ring_base[q][31:6] <= (ring_base[q][31:6] & keep_mask[31:6]) | write_bits[31:6];
          end
          RING_BASE_HI: begin
            ring_base[q][63:32] <= (ring_base[q][63:32] & keep_mask) | write_bits;
          end
          RING_SIZE: begin
            if (apb_pstrb[0]) begin
              ring_size[q] <= apb_pwdata[4:0];
              ring_size_code[q] <= size_code(apb_pwdata[4:0]);
            end
          end
          RING_TAIL: begin
            ring_tail[q] <= (ring_tail[q] & keep_mask[15:0]) | write_bits[15:0];
          end
          RING_WEIGHT: begin
            if (apb_pstrb[0]) begin
              ring_weight[q] <= apb_pwdata[7:0];
            end
          end
          default: ;
        endcase
      end
    end

    // A finished drain pauses the ring, winning over a host write in the same cycle
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ring_pause[q] <= 1'b0;
        drain_request[q] <= 1'b0;
        abort_request[q] <= 1'b0;
      end else begin
        drain_request[q] <= 1'b0;
        abort_request[q] <= 1'b0;
        if (ring_write && ring_offset == RING_CTRL && apb_pstrb[0]) begin
          ring_pause[q] <= apb_pwdata[CtrlPause];
          drain_request[q] <= apb_pwdata[CtrlDrain];
          abort_request[q] <= apb_pwdata[CtrlAbort];
        end
        if (stat.ring_drained[q]) begin
          ring_pause[q] <= 1'b1;
        end
      end
    end

    assign ring_empty[q] = ((stat.ring_head[q] ^ ring_tail[q]) & index_mask(
        ring_size_code[q]
    )) == '0;

    // Show DRAINING until the edge that sets PAUSE and DRAINED
    // The ring ends its drain one edge before the register bank takes the drained pulse, so
    // DRAINING alone would read clear for a cycle on a ring that is not yet paused.
    assign ring_draining[q] = stat.ring_draining[q] || stat.ring_drained[q];

    always_comb begin
      cfg.ring[q].base = {ring_base[q], 6'd0};
      cfg.ring[q].size_log2 = ring_size_code[q];
      cfg.ring[q].tail = ring_tail[q];
      cfg.ring[q].weight = ring_weight[q];
      cfg.ring[q].pause = ring_pause[q];
    end
  end

  // Completion ring
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cring_base <= '0;
      cring_size <= SizeReset;
      cring_size_code <= SizeReset;
      cring_head <= '0;
    end else if (write_enable && cring_select) begin
      case (apb_paddr[4:0])
        REG_CRING_BASE_LO[4:0]: begin
          cring_base[31:6] <= (cring_base[31:6] & keep_mask[31:6]) | write_bits[31:6];
        end
        REG_CRING_BASE_HI[4:0]: begin
          cring_base[63:32] <= (cring_base[63:32] & keep_mask) | write_bits;
        end
        REG_CRING_SIZE[4:0]: begin
          if (apb_pstrb[0]) begin
            cring_size <= apb_pwdata[4:0];
            cring_size_code <= size_code(apb_pwdata[4:0]);
          end
        end
        REG_CRING_HEAD[4:0]: begin
          cring_head <= (cring_head & keep_mask[15:0]) | write_bits[15:0];
        end
        default: ;
      endcase
    end
  end

  // Configuration towards the core
  assign cfg.enable = enable;
  assign cfg.kv_base = {kv_base, 6'd0};
  assign cfg.frame_shift = frame_shift;
  assign cfg.drain_request = drain_request;
  assign cfg.abort_request = abort_request;
  assign cfg.cring.base = {cring_base, 6'd0};
  assign cfg.cring.size_log2 = cring_size_code;
  assign cfg.cring.head = cring_head;

  // Configuration slots
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    sk_regs_slot u_slot (
        .clk         (clk),
        .rst_n       (rst_n),
        .select      (slot_select && slot_number == SLOT_W'(s)),
        .write_enable(write_enable),
        .offset      (apb_paddr[5:0]),
        .write_data  (apb_pwdata),
        .write_strobe(apb_pstrb),
        .hit         (slot_hit[s]),
        .read_data   (slot_read_data[s]),
        .active      (cfg.slot[s]),
        .generation  (cfg.slot_gen[s])
    );
  end

  // Counters
  sk_regs_counters u_counters (
      .clk           (clk),
      .rst_n         (rst_n),
      .select        (counter_select),
      .clear_write   (write_enable && apb_pstrb[0] && apb_pwdata[0]),
      .offset        (apb_paddr[5:0]),
      .hit           (counter_hit),
      .read_data     (counter_read_data),
      .enable        (enable),
      .read_beat     (stat.read_beat),
      .write_beat    (stat.write_beat),
      .record_written(stat.record_written),
      .job_failed    (stat.job_failed),
      .record_lost   (stat.record_lost),
      .btc_hit       (stat.btc_hit),
      .btc_miss      (stat.btc_miss),
      .fence_done    (stat.fence_done),
      .fence_cycles  (stat.fence_cycles)
  );

  // Read multiplexer
  always_comb begin
    hit = 1'b0;
    read_data = '0;
    if (global_select) begin
      hit = 1'b1;
      case (apb_paddr)
        REG_ID: read_data = BLOCK_ID;
        REG_PARAMS: read_data = Params;
        REG_CTRL: read_data = APB_DATA_W'(enable);
        REG_STATUS: read_data = APB_DATA_W'(stat.idle);
        REG_KV_BASE_LO: read_data = {kv_base[31:6], 6'd0};
        REG_KV_BASE_HI: read_data = kv_base[63:32];
        REG_FRAME_SHIFT: read_data = APB_DATA_W'(frame_shift);
        REG_IRQ_STATUS: read_data = APB_DATA_W'(irq_status);
        REG_IRQ_ENABLE: read_data = APB_DATA_W'(irq_enable);
        REG_ERR_INFO: read_data = {8'd0, err_lost_status, 6'd0, err_queue, err_status};
        REG_ERR_TAG: read_data = {err_index, err_tag};
        REG_ERR_SLOT: read_data = APB_DATA_W'(err_slot);
        default: hit = 1'b0;
      endcase
    end else if (ring_select) begin
      hit = 1'b1;
      case (ring_offset)
        RING_BASE_LO: read_data = {ring_base[ring_number][31:6], 6'd0};
        RING_BASE_HI: read_data = ring_base[ring_number][63:32];
        RING_SIZE: read_data = APB_DATA_W'(ring_size[ring_number]);
        RING_HEAD: read_data = APB_DATA_W'(stat.ring_head[ring_number]);
        RING_TAIL: read_data = APB_DATA_W'(ring_tail[ring_number]);
        RING_WEIGHT: read_data = APB_DATA_W'(ring_weight[ring_number]);
        RING_CTRL: begin
          read_data[CtrlPause] = ring_pause[ring_number];
          read_data[CtrlDrain] = ring_draining[ring_number];
          read_data[CtrlAbort] = stat.ring_aborting[ring_number];
        end
        RING_STATUS: begin
          read_data[0] = ring_pause[ring_number];
          read_data[1] = ring_draining[ring_number];
          read_data[2] = stat.ring_aborting[ring_number];
          read_data[3] = ring_empty[ring_number];
        end
        default: hit = 1'b0;
      endcase
    end else if (cring_select) begin
      hit = 1'b1;
      case (apb_paddr[4:0])
        REG_CRING_BASE_LO[4:0]: read_data = {cring_base[31:6], 6'd0};
        REG_CRING_BASE_HI[4:0]: read_data = cring_base[63:32];
        REG_CRING_SIZE[4:0]: read_data = APB_DATA_W'(cring_size);
        REG_CRING_HEAD[4:0]: read_data = APB_DATA_W'(cring_head);
        REG_CRING_TAIL[4:0]: read_data = APB_DATA_W'(stat.cring_tail);
        default: hit = 1'b0;
      endcase
    end else if (counter_select) begin
      hit = counter_hit;
      read_data = counter_read_data;
    end else if (slot_select) begin
      hit = slot_hit[slot_number];
      read_data = slot_read_data[slot_number];
    end
  end

  // Complete every access after one wait state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_pready  <= 1'b0;
      apb_pslverr <= 1'b0;
      apb_prdata  <= '0;
    end else begin
      apb_pready  <= access;
      apb_pslverr <= access && !hit;
      apb_prdata  <= (access && !apb_pwrite && hit) ? read_data : '0;
    end
  end

endmodule
