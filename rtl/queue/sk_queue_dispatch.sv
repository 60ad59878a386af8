// Ring arbitration and dispatch

module sk_queue_dispatch
  import sk_pkg::*;
  import sk_queue_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                 [  QUEUES-1:0]      offer,
    input  logic                 [  QUEUES-1:0]      checking,
    input  sk_queue_head_t       [  QUEUES-1:0]      head,
    input  logic                 [  QUEUES-1:0][7:0] weight,
    output logic                 [  QUEUES-1:0]      grant,
    input  logic                                     free_valid,
    input  logic                 [   JOB_W-1:0]      free_entry,
    output logic                                     alloc_valid,
    output logic                 [   JOB_W-1:0]      alloc_entry,
    output sk_queue_alloc_t                          alloc,
    input  logic                 [CONTEXTS-1:0]      kill,
    input  logic                 [    JOBS-1:0]      job_kill,
           sk_dispatch_if.source                     dispatch,
           sk_cmd_if.source                          cmd,
           sk_inval_if.source                        inval
);

  logic           [  QUEUES-1:0] request;
  logic           [  QUEUES-1:0] arb_grant;
  logic           [ QUEUE_W-1:0] winner;
  sk_queue_head_t                winner_head;
  logic           [  PAGE_W-1:0] winner_src_page;
  logic           [  PAGE_W-1:0] winner_dst_page;
  logic           [ LINES_W-1:0] winner_k_lines;
  logic           [ LINES_W-1:0] winner_v_lines;
  sk_slot_t                      winner_slot;
  logic                          granted;
  logic                          bubble;
  logic           [  QUEUES-1:0] holder;
  logic                          hold;
  logic           [CONTEXTS-1:0] ctx_open;
  logic           [CONTEXTS-1:0] ctx_reserved;
  logic           [CONTEXTS-1:0] ctx_handed;
  logic           [   CTX_W-1:0] ctx_pick;
  logic                          attention_busy;
  logic                          attention_start;
  logic                          fp8_job;
  logic           [  FP32_W-1:0] score_scale;
  logic           [  FP32_W-1:0] k_scale;
  logic                          product_valid;
  logic           [  FP32_W-1:0] product;
  logic                          dispatched;

  // The copy view of the winner is read only for the command fields
  /* verilator lint_off UNUSEDSIGNAL */
  sk_cmd_desc_t                  copy_view;
  /* verilator lint_on UNUSEDSIGNAL */

  // Free context not already promised to a job in flight
  assign ctx_open = dispatch.free & ~ctx_reserved;

  always_comb begin
    ctx_pick = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (ctx_open[c]) begin
        ctx_pick = CTX_W'(c);
      end
    end
  end

  // Wait while the turn holder checks its next head, because a grant to another ring would end
  // the turn. Each head is checked within two cycles, which bounds the wait.
  assign hold = |(holder & checking);

  // Heads that can take their resources this cycle. Every kind waits while an attention job is
  // handed to its context, because a grant to a command, an invalidation or a rejected head in
  // those cycles would end the turn of a ring whose next attention head is dispatchable.
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      request[q] = offer[q] && !bubble && !hold && !attention_busy && free_valid;
      unique case (head[q].kind)
        KIND_ATTENTION: request[q] = request[q] && |ctx_open;
        KIND_COMMAND: request[q] = request[q] && !cmd.valid;
        KIND_INVALIDATE: request[q] = request[q] && !inval.req_valid;
        default: ;
      endcase
    end
  end

  sk_wrr_arb #(
      .N           (QUEUES),
      .WEIGHT_WIDTH(8)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .weight     (weight),
      .advance    (granted),
      .grant      (arb_grant),
      .grant_index(winner),
      .holder     (holder)
  );

  assign granted = |request;
  assign grant = granted ? arb_grant : '0;
  assign winner_head = head[winner];

  // Fields of the copy view
  assign copy_view = sk_cmd_desc_t'(winner_head.desc);
  assign winner_src_page = copy_view.src_page;
  assign winner_dst_page = copy_view.dst_page;
  assign winner_k_lines = copy_view.k_lines;
  assign winner_v_lines = copy_view.v_lines;
  assign winner_slot = winner_head.slot;

  // Leave one cycle after a grant so the ring checks see the new entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bubble <= 1'b0;
    end else begin
      bubble <= granted;
    end
  end

  // Job-table entry
  assign alloc_valid = granted;
  assign alloc_entry = free_entry;

  always_comb begin
    alloc.kind = winner_head.kind;
    alloc.status = winner_head.status;
    alloc.abort_mark = winner_head.abort_mark;
    alloc.queue_number = winner;
    alloc.ring_index = winner_head.index;
    alloc.tag = winner_head.desc.tag;
    alloc.key = {winner_head.desc.seq_id, winner_head.desc.layer, winner_head.desc.kv_head};
    alloc.append = winner_head.kind == KIND_ATTENTION && winner_head.desc.new_rows != '0;
    alloc.ctx = ctx_pick;

    // An unreadable descriptor has no tag
    if (winner_head.kind == KIND_REJECT && winner_head.status == ST_BUS) begin
      alloc.tag = '0;
    end
  end

  // Attention job from descriptor and slot snapshot
  always_ff @(posedge clk) begin
    if (granted && winner_head.kind == KIND_ATTENTION) begin
      dispatch.ctx <= ctx_pick;
      dispatch.job.job <= free_entry;
      dispatch.job.tag <= winner_head.desc.tag;
      dispatch.job.seq_id <= winner_head.desc.seq_id;
      dispatch.job.layer <= winner_head.desc.layer;
      dispatch.job.kv_head <= winner_head.desc.kv_head;
      dispatch.job.token_start <= winner_head.desc.token_start;
      dispatch.job.token_end <= winner_head.desc.token_end;
      dispatch.job.qpos0 <= winner_head.desc.qpos0;
      dispatch.job.qtok <= winner_head.desc.qtok;
      dispatch.job.rows <= winner_head.rows;
      dispatch.job.group <= {1'b0, winner_slot.group_m1} + 5'd1;
      dispatch.job.new_rows <= winner_head.desc.new_rows;
      dispatch.job.q_addr <= winner_head.desc.q_addr;
      dispatch.job.out_addr <= winner_head.desc.out_addr;
      dispatch.job.lse_addr <= winner_head.desc.lse_addr;
      dispatch.job.bt_addr <= winner_head.desc.bt_addr;
      dispatch.job.new_addr <= winner_head.desc.new_addr;
      dispatch.job.head_dim <= winner_slot.head_dim;
      dispatch.job.page <= winner_slot.page;
      dispatch.job.fp8 <= winner_slot.fp8;
      dispatch.job.causal <= winner_slot.causal;
      dispatch.job.window <= winner_slot.window;
      dispatch.job.score_c <= winner_slot.score_scale;
      dispatch.job.v_scale <= winner_slot.fp8 ? winner_slot.v_scale : FP32_ONE;
      dispatch.job.k_inv_scale <= winner_slot.k_inv_scale;
      dispatch.job.v_inv_scale <= winner_slot.v_inv_scale;
      fp8_job <= winner_slot.fp8;
      score_scale <= winner_slot.score_scale;
      k_scale <= winner_slot.k_scale;
    end else if (product_valid && fp8_job) begin
      dispatch.job.score_c <= product;
    end
  end

  // FP8 slots scale scores by score_scale * k_scale
  sk_fp32_mul u_score_mul (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (attention_start),
      .in_a      (score_scale),
      .in_b      (k_scale),
      .out_valid (product_valid),
      .out_result(product)
  );

  assign dispatched = dispatch.valid && dispatch.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      attention_busy  <= 1'b0;
      attention_start <= 1'b0;
      dispatch.valid  <= 1'b0;
    end else begin
      attention_start <= granted && winner_head.kind == KIND_ATTENTION;
      if (granted && winner_head.kind == KIND_ATTENTION) begin
        attention_busy <= 1'b1;
      end
      if (product_valid) begin
        dispatch.valid <= 1'b1;
      end
      if (dispatched) begin
        dispatch.valid <= 1'b0;
        attention_busy <= 1'b0;
      end
    end
  end

  // A context stays promised until the store shows it taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_reserved <= '0;
      ctx_handed   <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (granted && winner_head.kind == KIND_ATTENTION && ctx_pick == CTX_W'(c)) begin
          ctx_reserved[c] <= 1'b1;
        end
        if (dispatched && dispatch.ctx == CTX_W'(c)) begin
          ctx_handed[c] <= 1'b1;
        end
        if (ctx_handed[c] && !dispatch.free[c]) begin
          ctx_reserved[c] <= 1'b0;
          ctx_handed[c]   <= 1'b0;
        end
      end
    end
  end

  assign dispatch.kill = kill;
  assign dispatch.job_kill = job_kill;

  // Copy and compress commands
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd.valid <= 1'b0;
    end else if (granted && winner_head.kind == KIND_COMMAND) begin
      cmd.valid <= 1'b1;
    end else if (cmd.ready) begin
      cmd.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (granted && winner_head.kind == KIND_COMMAND) begin
      cmd.job <= free_entry;
      cmd.compress <= winner_head.desc.opcode == OP_COMPRESS;
      cmd.src_page <= winner_src_page;
      cmd.dst_page <= winner_dst_page;
      cmd.k_lines <= winner_k_lines;
      cmd.v_lines <= winner_v_lines;
      cmd.head_dim <= winner_slot.head_dim;
      cmd.page <= winner_slot.page;
    end
  end

  // Invalidations
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inval.req_valid <= 1'b0;
    end else if (granted && winner_head.kind == KIND_INVALIDATE) begin
      inval.req_valid <= 1'b1;
    end else if (inval.req_ready) begin
      inval.req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (granted && winner_head.kind == KIND_INVALIDATE) begin
      inval.req_all <= winner_head.desc.opcode == OP_INVAL_ALL;
      inval.req_seq <= winner_head.desc.seq_id;
      inval.req_job <= free_entry;
    end
  end

endmodule
