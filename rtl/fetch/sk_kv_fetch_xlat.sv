// KV fetch translation look-ahead

module sk_kv_fetch_xlat
  import sk_pkg::*;
  import sk_kv_fetch_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic             [      CONTEXTS-1:0] present,
    input  logic             [       ORDER_W-1:0] order           [    CONTEXTS],
    input  logic             [      CONTEXTS-1:0] gen,
    input  logic             [      CONTEXTS-1:0] dead,
    input  sk_fetch_job_t                         job             [    CONTEXTS],
           sk_xlat_if.client                      xlat,
    input  logic             [         PORTS-1:0] use_valid,
    input  logic             [  XLAT_INDEX_W-1:0] use_index       [       PORTS],
    input  logic             [         PORTS-1:0] finish_valid,
    input  logic             [  XLAT_INDEX_W-1:0] finish_index    [       PORTS],
    input  logic             [  TRANSLATIONS-1:0] outstanding     [       PORTS][TAKES],
    output sk_fetch_slot_t                        slot            [TRANSLATIONS],
    output sk_bte_t                               entry           [TRANSLATIONS],
    output logic             [  TRANSLATIONS-1:0] usable,
    output logic             [  TRANSLATIONS-1:0] take,
    output logic             [  TRANSLATIONS-1:0] alive,
    output logic             [XLAT_POINTER_W-1:0] tail,
    output logic                                  xlat_fail,
    output logic             [         CTX_W-1:0] xlat_fail_ctx,
    output sk_status_e                            xlat_fail_status
);

  logic           [XLAT_POINTER_W-1:0] head;
  logic           [  XLAT_INDEX_W-1:0] head_index;
  logic           [  XLAT_INDEX_W-1:0] tail_index;
  sk_xlat_state_e                      state             [TRANSLATIONS];
  logic           [       EPOCH_W-1:0] entry_epoch       [TRANSLATIONS];
  logic           [  TRANSLATIONS-1:0] used;
  logic           [  TRANSLATIONS-1:0] counted;
  logic           [  TRANSLATIONS-1:0] spent;
  logic           [  TRANSLATIONS-1:0] orphan;
  logic           [  TRANSLATIONS-1:0] finished          [       PORTS];
  logic                                full;

  // Old part of a split slot, counted until its bursts return
  logic           [  TRANSLATIONS-1:0] held;
  logic           [       EPOCH_W-1:0] held_epoch        [TRANSLATIONS];
  logic           [  TRANSLATIONS-1:0] out_now;
  logic           [  TRANSLATIONS-1:0] out_held;
  logic           [  TRANSLATIONS-1:0] split;

  // Requester position
  logic                                walking;
  logic           [         CTX_W-1:0] walk_ctx;
  logic           [       BLOCK_W-1:0] walk_block;
  logic           [       ORDER_W-1:0] walk_order;
  logic                                found;
  logic           [         CTX_W-1:0] found_ctx;
  logic                                allocate;
  sk_fetch_slot_t                      new_slot;
  logic           [ TOKEN_INDEX_W-1:0] page_tokens_count;

  // Lookups
  logic           [  TRANSLATIONS-1:0] need;
  logic                                ask;
  logic           [  XLAT_INDEX_W-1:0] ask_index;
  logic                                answer;
  logic           [  XLAT_INDEX_W-1:0] answer_index;

  // Releases
  logic           [  TRANSLATIONS-1:0] done;
  logic           [  TRANSLATIONS-1:0] stale;
  logic           [  TRANSLATIONS-1:0] due;
  logic           [  TRANSLATIONS-1:0] held_due;
  logic                                release_now;
  logic                                release_held;
  logic           [  XLAT_INDEX_W-1:0] release_index;
  logic           [  XLAT_INDEX_W-1:0] due_index;
  logic           [  XLAT_INDEX_W-1:0] held_index;
  logic                                retire;

  assign head_index = head[XLAT_INDEX_W-1:0];
  assign tail_index = tail[XLAT_INDEX_W-1:0];
  assign full = (head ^ tail) == {1'b1, XLAT_INDEX_W'(0)};

  // Summarize slots
  always_comb begin
    for (int index = 0; index < TRANSLATIONS; index++) begin
      alive[index] = !orphan[index] && !dead[slot[index].ctx] &&
          slot[index].gen == gen[slot[index].ctx];
      need[index] = used[index] && state[index] == XLAT_NEED && alive[index];
      usable[index] = used[index] && counted[index] && state[index] == XLAT_READY &&
          entry_epoch[index] == xlat.epoch;
      out_now[index] = outstanding[0][take[index]][index] || outstanding[1][take[index]][index];
      out_held[index] = outstanding[0][!take[index]][index] || outstanding[1][!take[index]][index];
      done[index] = used[index] && counted[index] && !out_now[index] &&
          ((finished[0][index] && finished[1][index]) || !alive[index]);
      stale[index] = used[index] && counted[index] && alive[index] && state[index] == XLAT_READY &&
          !spent[index] && entry_epoch[index] != xlat.epoch;
      split[index] = used[index] && counted[index] && alive[index] && state[index] == XLAT_READY &&
          spent[index] && entry_epoch[index] != xlat.epoch &&
          !(finished[0][index] && finished[1][index]) && !held[index];
      due[index] = done[index] || stale[index];
      held_due[index] = held[index] && !out_held[index];
    end
  end

  // Find the next job in dispatch order
  always_comb begin
    found = 1'b0;
    found_ctx = '0;
    for (int index = 0; index < CONTEXTS; index++) begin
      if (present[index] && order[index] == walk_order) begin
        found = 1'b1;
        found_ctx = CTX_W'(index);
      end
    end
  end

  // Walk the blocks of one job at a time into the table
  always_comb begin
    case (job[walk_ctx].page)
      PG_16:   page_tokens_count = TOKEN_INDEX_W'(16);
      PG_32:   page_tokens_count = TOKEN_INDEX_W'(32);
      default: page_tokens_count = TOKEN_INDEX_W'(64);
    endcase
    new_slot.ctx = walk_ctx;
    new_slot.gen = gen[walk_ctx];
    new_slot.block = walk_block;
    new_slot.last = walk_block == job[walk_ctx].last_block;
    new_slot.token_lo = (walk_block == job[walk_ctx].first_block) ? job[walk_ctx].first_token : '0;
    new_slot.token_hi = new_slot.last ? job[walk_ctx].last_token : page_tokens_count;
  end

  assign allocate = walking && !dead[walk_ctx] && !full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walking <= 1'b0;
      walk_order <= '0;
    end else if (!walking) begin
      if (found && job[found_ctx].empty) begin
        walk_order <= walk_order + 1'b1;
      end else if (found) begin
        walking <= 1'b1;
      end
    end else if (dead[walk_ctx] || (allocate && new_slot.last)) begin
      walking <= 1'b0;
      walk_order <= walk_order + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!walking && found) begin
      walk_ctx   <= found_ctx;
      walk_block <= job[found_ctx].first_block;
    end else if (allocate) begin
      walk_block <= walk_block + 1'b1;
    end
  end

  // Ask for the oldest slot that needs a translation
  always_comb begin
    ask_index = head_index;
    for (int offset = TRANSLATIONS - 1; offset >= 0; offset--) begin
      if (need[head_index+XLAT_INDEX_W'(offset)]) begin
        ask_index = head_index + XLAT_INDEX_W'(offset);
      end
    end
  end

  assign ask = (!xlat.req_valid || xlat.req_ready) && |need;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xlat.req_valid <= 1'b0;
    end else if (!xlat.req_valid || xlat.req_ready) begin
      xlat.req_valid <= |need;
    end
  end

  always_ff @(posedge clk) begin
    if (ask) begin
      xlat.req_seq <= job[slot[ask_index].ctx].seq;
      xlat.req_layer <= job[slot[ask_index].ctx].layer;
      xlat.req_kv_head <= job[slot[ask_index].ctx].kv_head;
      xlat.req_bt_addr <= job[slot[ask_index].ctx].bt_addr;
      xlat.req_block <= slot[ask_index].block;
    end
  end

  // Match answers to slots in request order
  // Every request enters the order FIFO once and leaves with its answer, so it never overflows
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      order_valid;
  logic                      order_ready;
  logic [XLAT_POINTER_W-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sk_fifo #(
      .WIDTH(XLAT_INDEX_W),
      .DEPTH(TRANSLATIONS)
  ) u_answer_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ask),
      .in_ready (order_ready),
      .in_data  (ask_index),
      .out_valid(order_valid),
      .out_ready(xlat.rsp_valid),
      .out_data (answer_index),
      .count    (order_count)
  );

  assign answer = xlat.rsp_valid;
  assign xlat_fail = answer && (xlat.rsp_invalid || xlat.rsp_bus_error) && alive[answer_index];
  assign xlat_fail_ctx = slot[answer_index].ctx;
  assign xlat_fail_status = xlat.rsp_invalid ? ST_INVALID_XLAT : ST_BUS;

  // Release one translation per cycle, old parts first, lowest slot first
  always_comb begin
    due_index  = '0;
    held_index = '0;
    for (int index = TRANSLATIONS - 1; index >= 0; index--) begin
      if (due[index]) begin
        due_index = XLAT_INDEX_W'(index);
      end
      if (held_due[index]) begin
        held_index = XLAT_INDEX_W'(index);
      end
    end
    release_held  = |held_due;
    release_now   = |held_due || |due;
    release_index = release_held ? held_index : due_index;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xlat.release_valid <= 1'b0;
    end else begin
      xlat.release_valid <= release_now;
    end
  end

  always_ff @(posedge clk) begin
    if (release_now) begin
      xlat.release_epoch <= release_held ? held_epoch[release_index] : entry_epoch[release_index];
    end
  end

  // Retire the oldest slot once both ports are past it and nothing of it is counted
  assign retire = used[head_index] && state[head_index] != XLAT_ASKED && !counted[head_index] &&
      !held[head_index] && finished[0][head_index] && finished[1][head_index] &&
      !out_now[head_index] && !out_held[head_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
    end else begin
      if (retire) begin
        head <= head + 1'b1;
      end
      if (allocate) begin
        tail <= tail + 1'b1;
      end
    end
  end

  // Update slot state
  for (genvar index = 0; index < TRANSLATIONS; index++) begin : g_slot
    logic allocating;
    logic asking;
    logic answering;
    logic releasing;
    logic dropping;

    assign allocating = allocate && tail_index == XLAT_INDEX_W'(index);
    assign asking = ask && ask_index == XLAT_INDEX_W'(index);
    assign answering = answer && answer_index == XLAT_INDEX_W'(index);
    assign releasing = release_now && !release_held && release_index == XLAT_INDEX_W'(index);
    assign dropping = release_now && release_held && release_index == XLAT_INDEX_W'(index);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        used[index] <= 1'b0;
        counted[index] <= 1'b0;
        state[index] <= XLAT_NEED;
      end else begin
        if (allocating) begin
          used[index] <= 1'b1;
        end else if (retire && head_index == XLAT_INDEX_W'(index)) begin
          used[index] <= 1'b0;
        end
        if (answering) begin
          counted[index] <= !(xlat.rsp_invalid || xlat.rsp_bus_error);
        end else if (releasing || split[index]) begin
          counted[index] <= 1'b0;
        end
        if (allocating) begin
          state[index] <= XLAT_NEED;
        end else if (asking) begin
          state[index] <= XLAT_ASKED;
        end else if (answering) begin
          state[index] <= (xlat.rsp_invalid || xlat.rsp_bus_error) ? XLAT_FAILED : XLAT_READY;
        end else if ((releasing && stale[index]) || split[index]) begin
          state[index] <= XLAT_NEED;
        end
      end
    end

    // Keep a slot of a dead job dead. The generation bit of a context repeats every second job,
    // so a later job of the context would otherwise take the slot and its answer for its own.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        orphan[index] <= 1'b0;
      end else if (allocating) begin
        orphan[index] <= 1'b0;
      end else if (used[index] && !alive[index]) begin
        orphan[index] <= 1'b1;
      end
    end

    // Move a used old-epoch translation aside when work is left for a new one. Its bursts
    // keep the old take, so their return releases only the old part.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held[index]  <= 1'b0;
        take[index]  <= 1'b0;
        spent[index] <= 1'b0;
      end else if (allocating) begin
        held[index]  <= 1'b0;
        take[index]  <= 1'b0;
        spent[index] <= 1'b0;
      end else begin
        if (split[index]) begin
          held[index] <= 1'b1;
        end else if (dropping) begin
          held[index] <= 1'b0;
        end
        if (split[index] || (releasing && stale[index])) begin
          take[index]  <= !take[index];
          spent[index] <= 1'b0;
        end else if ((use_valid[0] && use_index[0] == XLAT_INDEX_W'(index)) ||
                     (use_valid[1] && use_index[1] == XLAT_INDEX_W'(index))) begin
          spent[index] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (split[index]) begin
        held_epoch[index] <= entry_epoch[index];
      end
    end

    always_ff @(posedge clk) begin
      if (allocating) begin
        slot[index] <= new_slot;
      end
    end

    always_ff @(posedge clk) begin
      if (answering) begin
        entry[index] <= xlat.rsp_entry;
        entry_epoch[index] <= xlat.rsp_epoch;
      end
    end

    for (genvar port = 0; port < PORTS; port++) begin : g_port
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          finished[port][index] <= 1'b0;
        end else if (allocating) begin
          finished[port][index] <= 1'b0;
        end else if (finish_valid[port] && finish_index[port] == XLAT_INDEX_W'(index)) begin
          finished[port][index] <= 1'b1;
        end
      end
    end
  end

endmodule
