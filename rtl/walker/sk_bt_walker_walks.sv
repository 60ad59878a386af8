// Block-table walks in flight

module sk_bt_walker_walks
  import sk_pkg::*;
  import sk_bt_walker_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        miss_valid,
    input  sk_walk_key_t                miss_key,
    input  logic           [ADDR_W-1:0] miss_bt_addr,
    output logic           [WALK_W-1:0] miss_walk,
    output logic                        miss_final,
    output logic           [  WALK_W:0] free_walks,
    input  logic                        inval_apply,
           sk_rd_if.client              line_rd,
    input  logic                        line_ready,
    output logic                        commit_valid,
    output logic           [WALK_W-1:0] commit_walk,
    output logic                        commit_stale,
    output logic                        commit_error,
    output sk_walk_key_t                commit_key,
    output sk_bte_t                     commit_line [BTE_PER_LINE],
    input  logic                        rewalk
);

  typedef enum logic [1:0] {
    WALK_FREE,
    WALK_WAIT,
    WALK_SEND,
    WALK_READ
  } walk_state_e;

  walk_state_e               state            [WALKS];
  logic                      stale            [WALKS];
  sk_walk_key_t              key              [WALKS];
  logic         [ADDR_W-1:0] bt_addr          [WALKS];
  logic         [ WALKS-1:0] key_match;
  logic         [ WALKS-1:0] free_slot;
  logic         [ WALKS-1:0] wait_slot;
  logic         [ WALKS-1:0] pick_free;
  logic         [ WALKS-1:0] pick_match;
  logic         [ WALKS-1:0] pick_wait;
  logic         [WALK_W-1:0] free_index;
  logic         [WALK_W-1:0] match_index;
  logic         [WALK_W-1:0] wait_index;
  logic                      merge;
  logic                      allocate;
  logic                      request_load;
  logic                      request_taken;
  logic         [WALK_W-1:0] request_walk;
  logic         [WALK_W-1:0] order_walk;
  // Every walk enters the order FIFO once and leaves once, so it never overflows or runs dry
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      order_valid;
  logic                      order_ready;
  logic         [  WALK_W:0] order_count;
  logic                      unused_line_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      rearm;

  // Summarize slots
  always_comb begin
    for (int walk = 0; walk < WALKS; walk++) begin
      free_slot[walk] = state[walk] == WALK_FREE;
      wait_slot[walk] = state[walk] == WALK_WAIT;
      key_match[walk] = state[walk] != WALK_FREE && key[walk] == miss_key &&
          !(commit_valid && commit_walk == WALK_W'(walk));
    end
  end

  sk_popcount #(
      .WIDTH(WALKS)
  ) u_free_walks (
      .bits (free_slot),
      .count(free_walks)
  );

  // Pick the lowest index of each set
  always_comb begin
    pick_free   = free_slot & ~(free_slot - 1'b1);
    pick_match  = key_match & ~(key_match - 1'b1);
    pick_wait   = wait_slot & ~(wait_slot - 1'b1);
    free_index  = '0;
    match_index = '0;
    wait_index  = '0;
    for (int walk = 0; walk < WALKS; walk++) begin
      if (pick_free[walk]) begin
        free_index = WALK_W'(walk);
      end
      if (pick_match[walk]) begin
        match_index = WALK_W'(walk);
      end
      if (pick_wait[walk]) begin
        wait_index = WALK_W'(walk);
      end
    end
  end

  // Merge into a walk of the same line or start one
  assign merge = miss_valid && |key_match;
  assign allocate = miss_valid && !(|key_match);
  assign miss_walk = merge ? match_index : free_index;
  assign miss_final = !merge || state[match_index] != WALK_READ;

  // Request line reads
  assign request_taken = line_rd.req_valid && line_rd.req_ready;
  assign request_load = (!line_rd.req_valid || line_rd.req_ready) && |wait_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_rd.req_valid <= 1'b0;
    end else if (!line_rd.req_valid || line_rd.req_ready) begin
      line_rd.req_valid <= |wait_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (request_load) begin
      request_walk <= wait_index;
      line_rd.req_addr <= bt_addr[wait_index] + (ADDR_W'(key[wait_index].line) << LINE_SHIFT);
    end
  end

  assign line_rd.req_beats = BEATS_W'(1);

  // Keep line reads, which answer every waiting job
  assign line_rd.req_ctx = '0;
  assign line_rd.req_cancel = '0;

  // Keep walks in read order
  sk_fifo #(
      .WIDTH(WALK_W),
      .DEPTH(WALKS)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (request_taken),
      .in_ready (order_ready),
      .in_data  (request_walk),
      .out_valid(order_valid),
      .out_ready(commit_valid),
      .out_data (order_walk),
      .count    (order_count)
  );

  // Commit a returned line
  assign line_rd.rsp_ready = line_ready;
  assign commit_valid = line_rd.rsp_valid && line_ready;
  assign commit_walk = order_walk;
  assign commit_stale = stale[order_walk];
  assign commit_error = line_rd.rsp_error;
  assign commit_key = key[order_walk];
  // A failed read answers its waiters even when an invalidation made the walk stale, because
  // the error belongs to the jobs that asked for the line and no data of it is used
  assign rearm = !commit_error && (commit_stale || rewalk);
  assign unused_line_last = line_rd.rsp_last;

  for (genvar entry = 0; entry < BTE_PER_LINE; entry++) begin : g_line
    assign commit_line[entry] = line_rd.rsp_data[entry*BTE_W+:BTE_W];
  end

  // Update walk slots
  for (genvar walk = 0; walk < WALKS; walk++) begin : g_walk
    logic committing;
    logic allocating;
    logic loading;
    logic sent;

    assign committing = commit_valid && commit_walk == WALK_W'(walk);
    assign allocating = allocate && free_index == WALK_W'(walk);
    assign loading = request_load && wait_index == WALK_W'(walk);
    assign sent = request_taken && request_walk == WALK_W'(walk);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state[walk] <= WALK_FREE;
      end else if (allocating) begin
        state[walk] <= WALK_WAIT;
      end else if (committing) begin
        state[walk] <= rearm ? WALK_WAIT : WALK_FREE;
      end else if (loading) begin
        state[walk] <= WALK_SEND;
      end else if (sent) begin
        state[walk] <= WALK_READ;
      end
    end

    // Only a walk whose line read has left can carry pre-invalidation data
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stale[walk] <= 1'b0;
      end else if (allocating || committing) begin
        stale[walk] <= 1'b0;
      end else if (inval_apply && (state[walk] == WALK_READ || sent)) begin
        stale[walk] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (allocating) begin
        key[walk] <= miss_key;
        bt_addr[walk] <= miss_bt_addr;
      end
    end
  end

endmodule
