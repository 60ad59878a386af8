// Descriptor ring read-ahead, head checks, drain and abort

module sk_queue_ring
  import sk_pkg::*;
  import sk_queue_pkg::*;
#(
    parameter int MAX_HEAD_DIM = 256
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         enable,
    input  logic           [      ADDR_W-1:0]            ring_base,
    input  logic           [             4:0]            ring_size_log2,
    input  logic           [RING_INDEX_W-1:0]            ring_tail,
    input  logic                                         ring_pause,
    input  logic                                         drain_request,
    input  logic                                         abort_request,
    input  sk_slot_t       [       SLOTS-1:0]            slot,
    input  logic           [       SLOTS-1:0][GEN_W-1:0] slot_gen,
    input  logic           [             5:0]            frame_shift,
    output logic                                         fetch_request,
    output logic           [      ADDR_W-1:0]            fetch_addr,
    input  logic                                         fetch_issue,
    input  logic                                         load_valid,
    input  logic           [      DATA_W-1:0]            load_data,
    input  logic                                         load_error,
    input  logic           [        JOBS-1:0][KEY_W-1:0] entry_key,
    input  logic           [        JOBS-1:0]            entry_append_pending,
    input  logic                                         queue_busy,
    input  logic                                         queue_aborting,
    output logic                                         offer,
    output logic                                         checking,
    output sk_queue_head_t                               head,
    input  logic                                         grant,
    output logic           [RING_INDEX_W-1:0]            ring_head,
    output logic                                         drained,
    output logic                                         draining,
    output logic                                         aborting
);

  localparam int CheckedAge = 2;
  localparam int AheadWidth = $clog2(DESC_AHEAD + 1);
  localparam int EntryWidth = DATA_W + 1;

  // Read-ahead: read pointer, descriptors read or in flight, and the FIFO whose output is HEAD
  logic         [RING_INDEX_W-1:0] read_pointer;
  logic         [  AheadWidth-1:0] ahead;
  logic                            issued;
  logic         [RING_INDEX_W-1:0] head_index;
  logic         [RING_INDEX_W-1:0] read_index;
  logic         [RING_INDEX_W-1:0] announced_count;
  logic         [RING_INDEX_W-1:0] abort_count;
  logic                            read_allowed;
  logic                            abort_read;
  logic                            head_valid;
  logic         [  EntryWidth-1:0] head_entry;
  // FIFO space and fill, read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            ahead_ready;
  logic         [  AheadWidth-1:0] ahead_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [             1:0] age;
  sk_desc_t                        desc;
  logic         [     LINES_W-1:0] copy_k_lines;
  logic         [     LINES_W-1:0] copy_v_lines;
  logic                            read_error;
  logic         [RING_INDEX_W-1:0] index_mask;
  logic         [RING_INDEX_W-1:0] tail;
  logic         [RING_INDEX_W-1:0] drain_tail;
  logic         [RING_INDEX_W-1:0] abort_tail;
  logic         [      DATA_W-1:0] descriptor_data;
  logic                            announced;
  logic                            abort_range;
  logic                            abort_walk;
  logic                            drain_stop;
  logic                            head_open;

  // The copy view of the head is read only for its line counts
  /* verilator lint_off UNUSEDSIGNAL */
  sk_cmd_desc_t                    copy_view;
  /* verilator lint_on UNUSEDSIGNAL */

  // Descriptor-only checks
  logic                            opcode_known;
  sk_job_kind_e                    opcode_kind;
  logic                            attention_bad;
  logic                            lines_bad;
  logic                            checked_known;
  sk_job_kind_e                    checked_kind;
  logic                            checked_compress;
  logic                            checked_attention_bad;
  logic                            checked_lines_bad;
  logic                            checked_has_new;
  logic         [       TOKEN_W:0] checked_new_end;

  // Slot and table checks
  sk_head_dim_e                    head_dim;
  logic         [             3:0] head_group_m1;
  sk_page_e                        head_page;
  logic         [       GEN_W-1:0] head_gen;
  logic         [             8:0] row_product;
  logic                            head_dim_too_large;
  logic                            slot_code_bad;
  logic                            rows_bad;
  logic                            new_end_bad;
  logic         [        JOBS-1:0] key_match;
  sk_job_kind_e                    kind_next;
  sk_status_e                      status_next;
  logic                            blocked_next;
  sk_job_kind_e                    offered_kind;
  sk_status_e                      offered_status;
  logic                            offered_abort_mark;
  logic                            offered_blocked;
  sk_slot_t                        offered_slot;
  logic         [      ROWS_W-1:0] offered_rows;

  // Ring indices are used modulo the ring size, also right after a SIZE change
  assign index_mask = RING_INDEX_W'((17'd1 << ring_size_log2) - 1'b1);
  assign tail = ring_tail & index_mask;
  assign head_index = ring_head & index_mask;
  assign read_index = read_pointer & index_mask;
  assign announced = head_index != tail;
  assign abort_range = abort_walk && head_index != abort_tail;
  assign drain_stop = draining && head_index == drain_tail;
  assign desc = sk_desc_t'(descriptor_data);

  // Line counts of the copy view
  assign copy_view = sk_cmd_desc_t'(descriptor_data);
  assign copy_k_lines = copy_view.k_lines;
  assign copy_v_lines = copy_view.v_lines;

  // Read-ahead FIFO of descriptors with their read-error bit. Its output is the descriptor at
  // HEAD, and a grant pops it. A read is issued only while the FIFO has room for it counting
  // the reads in flight, so a returning descriptor always finds space.
  sk_fifo #(
      .WIDTH(EntryWidth),
      .DEPTH(DESC_AHEAD)
  ) u_ahead (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (load_valid),
      .in_ready (ahead_ready),
      .in_data  ({load_error, load_data}),
      .out_valid(head_valid),
      .out_ready(grant),
      .out_data (head_entry),
      .count    (ahead_count)
  );

  assign read_error = head_entry[DATA_W];
  assign descriptor_data = head_entry[DATA_W-1:0];

  // Head, read pointer and the count of descriptors read ahead of HEAD
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_head <= '0;
      read_pointer <= '0;
      ahead <= '0;
      issued <= 1'b0;
      age <= '0;
    end else begin
      issued <= fetch_issue;
      ahead  <= ahead + AheadWidth'(fetch_issue) - AheadWidth'(grant);
      if (fetch_issue) begin
        read_pointer <= (read_index + 1'b1) & index_mask;
      end
      if (grant) begin
        ring_head <= (head_index + 1'b1) & index_mask;
      end

      // A new head, a grant or an abort restarts the two check stages
      if (!head_valid || grant || abort_request) begin
        age <= '0;
      end else if (age != 2'(CheckedAge)) begin
        age <= age + 1'b1;
      end
    end
  end

  // Read the next announced descriptor while fewer than DESC_AHEAD are ahead of HEAD, with
  // CTRL.ENABLE set or, for an abort, up to its recorded tail. Both limits are distances from
  // HEAD, so they hold across the wrap. The address register follows the read pointer one
  // cycle after an issue, so the ring skips that cycle.
  assign announced_count = (tail - head_index) & index_mask;
  assign abort_count = (abort_tail - head_index) & index_mask;
  assign abort_read = abort_walk && RING_INDEX_W'(ahead) < abort_count;
  assign read_allowed = RING_INDEX_W'(ahead) < announced_count && ahead != AheadWidth'(DESC_AHEAD);
  assign fetch_request = read_allowed && !issued && (enable || abort_read);

  always_ff @(posedge clk) begin
    fetch_addr <= ring_base + ADDR_W'({read_index, LINE_SHIFT'(0)});
  end

  // Opcode class
  always_comb begin
    opcode_known = 1'b1;
    opcode_kind  = KIND_REJECT;
    case (desc.opcode)
      OP_ATTENTION: opcode_kind = KIND_ATTENTION;
      OP_COPY, OP_COMPRESS: opcode_kind = KIND_COMMAND;
      OP_INVAL_SEQ, OP_INVAL_ALL: opcode_kind = KIND_INVALIDATE;
      default: opcode_known = 1'b0;
    endcase
  end

  // Attention fields that need no slot
  always_comb begin
    attention_bad = 1'b0;
    if (desc.qtok == '0 || desc.qtok > COUNT16_W'(MAX_QTOK)) begin
      attention_bad = 1'b1;
    end
    if (desc.token_start > desc.token_end) begin
      attention_bad = 1'b1;
    end
    if (desc.new_rows > COUNT16_W'(MAX_NEW_ROWS)) begin
      attention_bad = 1'b1;
    end
    if (desc.new_rows != '0 && desc.qpos0 < desc.token_start) begin
      attention_bad = 1'b1;
    end
    if (|{desc.q_addr[LINE_SHIFT-1:0], desc.out_addr[LINE_SHIFT-1:0], desc.lse_addr[LINE_SHIFT-1:0],
          desc.bt_addr[LINE_SHIFT-1:0], desc.new_addr[LINE_SHIFT-1:0]}) begin
      attention_bad = 1'b1;
    end
  end

  // Copy lengths against half a frame, 2^(frame_shift-7) lines
  always_comb begin
    lines_bad = 1'b0;
    if (frame_shift < 6'd7) begin
      lines_bad = copy_k_lines != '0 || copy_v_lines != '0;
    end else if (frame_shift < 6'd19) begin
      lines_bad = {1'b0, copy_k_lines} > (13'd1 << (frame_shift - 6'd7))
               || {1'b0, copy_v_lines} > (13'd1 << (frame_shift - 6'd7));
    end
  end

  always_ff @(posedge clk) begin
    checked_known <= opcode_known;
    checked_kind <= opcode_kind;
    checked_compress <= desc.opcode == OP_COMPRESS;
    checked_attention_bad <= attention_bad;
    checked_lines_bad <= lines_bad && desc.opcode == OP_COPY;
    checked_has_new <= desc.new_rows != '0;
    checked_new_end <= {1'b0, desc.qpos0} + (TOKEN_W + 1)'(desc.new_rows);
  end

  // Slot of the head
  assign head_dim = slot[desc.slot].head_dim;
  assign head_group_m1 = slot[desc.slot].group_m1;
  assign head_page = slot[desc.slot].page;
  assign head_gen = slot_gen[desc.slot];
  assign row_product = 9'({1'b0, head_group_m1} + 5'd1) * 9'(desc.qtok);
  assign head_dim_too_large = head_dim_elems(head_dim) > MAX_HEAD_DIM;
  assign slot_code_bad = head_dim == HD_RSVD || head_page == PG_RSVD || head_dim_too_large;
  assign rows_bad = row_product > 9'(MAX_ROWS);
  assign new_end_bad = checked_has_new && checked_new_end > {1'b0, desc.token_end};

  // Same sequence, layer and KV head with an append pending
  always_comb begin
    for (int entry = 0; entry < JOBS; entry++) begin
      key_match[entry] = entry_key[entry] == {desc.seq_id, desc.layer, desc.kv_head};
    end
  end

  // Validation order
  always_comb begin
    kind_next   = checked_kind;
    status_next = ST_SUCCESS;
    if (read_error) begin
      kind_next   = KIND_REJECT;
      status_next = ST_BUS;
    end else if (abort_range) begin
      kind_next   = KIND_REJECT;
      status_next = ST_ABORTED;
    end else if (!checked_known) begin
      kind_next   = KIND_REJECT;
      status_next = ST_BAD_DESC;
    end else if ((checked_kind == KIND_ATTENTION || checked_compress)
                 && desc.generation != head_gen) begin
      kind_next   = KIND_REJECT;
      status_next = ST_STALE_SLOT;
    end else if (checked_kind == KIND_ATTENTION
                 && (checked_attention_bad || new_end_bad || rows_bad || slot_code_bad)) begin
      kind_next   = KIND_REJECT;
      status_next = ST_BAD_DESC;
    end else if (checked_lines_bad || (checked_compress && slot_code_bad)) begin
      kind_next   = KIND_REJECT;
      status_next = ST_BAD_DESC;
    end
  end

  always_comb begin
    blocked_next = 1'b0;
    if (kind_next == KIND_ATTENTION) begin
      blocked_next = |(key_match & entry_append_pending);
    end else if (kind_next == KIND_COMMAND) begin
      blocked_next = |entry_append_pending;
    end
  end

  always_ff @(posedge clk) begin
    offered_kind <= kind_next;
    offered_status <= status_next;
    offered_abort_mark <= abort_range;
    offered_blocked <= blocked_next;
    offered_slot <= slot[desc.slot];
    offered_rows <= ROWS_W'(row_product);
  end

  // Offer a checked head. The check stage registers the slot with its generation, so a grant
  // uses the slot of the cycle before it and a commit is seen from the edge after its transfer.
  // A finished drain holds the ring for the cycle before the register bank shows PAUSE.
  assign head_open = !abort_request && !drain_stop && !drained;
  assign offer = head_valid && age == 2'(CheckedAge) && head_open && !offered_blocked
              && (offered_abort_mark || (enable && !ring_pause));

  // Report a head still in its checks that could then be offered, so that the dispatcher keeps
  // the turn of this ring. The abort cycle is left out to bound the wait to CheckedAge cycles.
  assign checking = head_valid && age != 2'(CheckedAge) && head_open
                 && (abort_range || (enable && !ring_pause));

  always_comb begin
    head.kind = offered_kind;
    head.status = offered_status;
    head.abort_mark = offered_abort_mark;
    head.index = head_index;
    head.rows = offered_rows;
    head.slot = offered_slot;
    head.desc = desc;
  end

  // Drain: stop at the recorded tail, then report once the queue has no entry left
  // A drain on a paused ring also waits for PAUSE to clear, even when an abort has already
  // completed every descriptor up to its tail, so the drain always ends by pausing the ring.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      draining <= 1'b0;
      drain_tail <= '0;
      drained <= 1'b0;
    end else begin
      drained <= 1'b0;
      if (drain_request) begin
        draining   <= 1'b1;
        drain_tail <= tail;
      end else if (drain_stop && !queue_busy && !ring_pause) begin
        draining <= 1'b0;
        drained  <= 1'b1;
      end
    end
  end

  // Abort: complete the recorded range, then wait for the terminated jobs
  // The walk ends for good when the head first reaches the recorded tail, because descriptors
  // announced later are dispatched normally and take the head past it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aborting   <= 1'b0;
      abort_walk <= 1'b0;
      abort_tail <= '0;
    end else if (abort_request) begin
      aborting   <= 1'b1;
      abort_walk <= 1'b1;
      abort_tail <= tail;
    end else begin
      if (head_index == abort_tail) begin
        abort_walk <= 1'b0;
      end
      if (aborting && !abort_range && !queue_aborting) begin
        aborting <= 1'b0;
      end
    end
  end

endmodule
