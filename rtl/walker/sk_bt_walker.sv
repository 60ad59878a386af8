// Block-table walker

module sk_bt_walker
  import sk_pkg::*;
  import sk_bt_walker_pkg::*;
#(
    parameter int BTC_ENTRIES = 256
) (
    input logic             clk,
    input logic             rst_n,
          sk_xlat_if.server xlat_fetch,
          sk_xlat_if.server xlat_append,
          sk_inval_if.sink  inval,
          sk_rd_if.client   line_rd,
          sk_stat_if.walker stat
);

  localparam int Sets = BTC_ENTRIES / WAYS;
  localparam int SetWidth = $clog2(Sets);
  localparam int WordWidth = $bits(sk_btc_word_t);
  localparam int LookupWidth = $bits(sk_lookup_t);

  if (BTC_ENTRIES < 16 || (BTC_ENTRIES & (BTC_ENTRIES - 1)) != 0) begin : g_entries_check
    $error("sk_bt_walker BTC_ENTRIES must be a power of two of at least 16");
  end

  typedef enum logic {
    OP_LOOKUP,
    OP_FILL
  } op_kind_e;

  // Client lookups
  logic            [      CLIENTS-1:0] client_valid;
  logic            [      CLIENTS-1:0] client_ready;
  sk_lookup_t                          request_in        [     CLIENTS];
  sk_lookup_t                          request           [     CLIENTS];
  logic            [      CLIENTS-1:0] request_valid;
  logic            [      CLIENTS-1:0] request_take;
  logic            [      CLIENTS-1:0] request_space;
  logic            [      CLIENTS-1:0] grant;
  logic                                grant_index;
  logic                                lookup_allowed;
  logic                                lookup_take;

  // Answer queues
  logic            [    PENDING_W-1:0] alloc_slot        [     CLIENTS];
  logic            [      PENDING_W:0] answered          [     CLIENTS];
  logic            [      CLIENTS-1:0] rewalk;
  logic            [      CLIENTS-1:0] answer_valid;
  sk_xlat_answer_t                     answer            [     CLIENTS];
  logic            [      CLIENTS-1:0] release_valid;
  logic            [      EPOCH_W-1:0] release_epoch     [     CLIENTS];
  logic            [    PENDING_W+1:0] handed_over;

  // Walks and fence
  logic            [       WALK_W-1:0] miss_walk;
  logic                                miss_final;
  logic            [         WALK_W:0] free_walks;
  logic                                line_ready;
  logic                                commit_valid;
  logic            [       WALK_W-1:0] commit_walk;
  logic                                commit_stale;
  logic                                commit_error;
  sk_walk_key_t                        commit_key;
  sk_bte_t                             commit_line       [BTE_PER_LINE];
  logic            [      EPOCH_W-1:0] epoch;
  logic                                apply;
  logic                                apply_all;
  logic            [        SEQ_W-1:0] apply_seq;

  // Fill buffer
  logic            [ BTE_PER_LINE-1:0] fill_pending;
  logic            [ BTE_PER_LINE-1:0] fill_pending_next;
  logic            [ BTE_PER_LINE-1:0] fill_pick;
  logic            [ENTRY_INDEX_W-1:0] fill_index;
  logic                                fill_load;
  logic                                fill_take;
  logic                                fill_live;
  logic                                fill_match;
  sk_walk_key_t                        fill_key;
  sk_bte_t                             fill_line         [BTE_PER_LINE];

  // Lookup stage
  logic                                l0_valid;
  op_kind_e                            l0_kind;
  sk_lookup_t                          l0_lookup;
  sk_btc_data_t                        l0_data;
  logic            [     SetWidth-1:0] l0_set;

  // Hit stage
  logic                                l1_valid;
  op_kind_e                            l1_kind;
  logic                                l1_client;
  logic            [    PENDING_W-1:0] l1_slot;
  sk_lookup_t                          l1_lookup;
  sk_btc_data_t                        l1_data;
  logic            [     SetWidth-1:0] l1_set;
  sk_btc_word_t                        ram_word          [        WAYS];
  sk_btc_word_t                        way_word          [        WAYS];
  sk_btc_tag_t                         l1_tag;
  logic            [         WAYS-1:0] way_match;
  logic                                cached;
  logic                                hit;
  sk_btc_data_t                        hit_data;
  logic                                l1_lookup_valid;

  // Install
  logic                                install;
  logic            [        WAY_W-1:0] install_way;
  sk_btc_word_t                        install_word;
  logic            [         WAYS-1:0] free_way;
  logic                                bypass_valid;
  logic            [     SetWidth-1:0] bypass_set;
  logic            [        WAY_W-1:0] bypass_way;
  sk_btc_word_t                        bypass_word;

  // Tags in flops
  logic            [         WAYS-1:0] way_valid         [        Sets];
  logic            [        SEQ_W-1:0] way_seq           [        Sets] [WAYS];
  logic            [        WAY_W-1:0] victim            [        Sets];

  // Register client requests
  assign client_valid = {xlat_append.req_valid, xlat_fetch.req_valid};
  assign xlat_fetch.req_ready = client_ready[CLIENT_FETCH];
  assign xlat_append.req_ready = client_ready[CLIENT_APPEND];

  assign request_in[CLIENT_FETCH] = '{
          seq: xlat_fetch.req_seq,
          layer: xlat_fetch.req_layer,
          kv_head: xlat_fetch.req_kv_head,
          block: xlat_fetch.req_block,
          bt_addr: xlat_fetch.req_bt_addr
      };
  assign request_in[CLIENT_APPEND] = '{
          seq: xlat_append.req_seq,
          layer: xlat_append.req_layer,
          kv_head: xlat_append.req_kv_head,
          block: xlat_append.req_block,
          bt_addr: xlat_append.req_bt_addr
      };

  for (genvar client = 0; client < CLIENTS; client++) begin : g_client_slice
    sk_reg_slice #(
        .WIDTH(LookupWidth)
    ) u_slice (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (client_valid[client]),
        .in_ready (client_ready[client]),
        .in_data  (request_in[client]),
        .out_valid(request_valid[client]),
        .out_ready(request_take[client]),
        .out_data (request[client])
    );
  end

  // Admit a lookup only while a walk slot is sure to be free when it misses
  assign lookup_allowed = free_walks > (WALK_W + 1)'(l1_valid && l1_kind == OP_LOOKUP);

  sk_rr_arb #(
      .N(CLIENTS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request_valid & request_space),
      .advance    (lookup_take),
      .grant      (grant),
      .grant_index(grant_index)
  );

  assign lookup_take = lookup_allowed && |(request_valid & request_space);
  assign request_take = lookup_take ? grant : '0;

  // Give fill entries the slots lookups leave, so a line of eight valid entries
  // needs eight free cycles to install
  assign fill_pick = fill_pending & ~(fill_pending - 1'b1);

  always_comb begin
    fill_index = '0;
    for (int entry = 0; entry < BTE_PER_LINE; entry++) begin
      if (fill_pick[entry]) begin
        fill_index = ENTRY_INDEX_W'(entry);
      end
    end
  end

  assign fill_take = |fill_pending && !lookup_take && !apply;

  // Select the operation and read the set
  always_comb begin
    l0_valid = lookup_take || fill_take;
    l0_kind = lookup_take ? OP_LOOKUP : OP_FILL;
    l0_lookup = request[grant_index];
    l0_data = '{
        v_lines: fill_line[fill_index].v_lines,
        k_lines: fill_line[fill_index].k_lines,
        page: fill_line[fill_index].page,
        format: fill_line[fill_index].format
    };
    if (!lookup_take) begin
      l0_lookup.seq = fill_key.seq;
      l0_lookup.layer = fill_key.layer;
      l0_lookup.kv_head = fill_key.kv_head;
      l0_lookup.block = {fill_key.line, fill_index};
      l0_lookup.bt_addr = '0;
    end
    // Spread heads and layers of one sequence over the sets
    l0_set = l0_lookup.block[SetWidth-1:0] ^ l0_lookup.layer[SetWidth-1:0] ^
        l0_lookup.kv_head[SetWidth-1:0] ^ l0_lookup.seq[SetWidth-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      l1_valid <= 1'b0;
    end else begin
      l1_valid <= l0_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (l0_valid) begin
      l1_kind <= l0_kind;
      l1_client <= grant_index;
      l1_slot <= alloc_slot[grant_index];
      l1_lookup <= l0_lookup;
      l1_data <= l0_data;
      l1_set <= l0_set;
    end
  end

  // Keep tags and translations in one RAM per way
  for (genvar way = 0; way < WAYS; way++) begin : g_way
    sk_ram_1r1w #(
        .DEPTH(Sets),
        .WIDTH(WordWidth)
    ) u_ram (
        .clk          (clk),
        .write_enable (install && install_way == WAY_W'(way)),
        .write_address(l1_set),
        .write_data   (install_word),
        .read_enable  (l0_valid),
        .read_address (l0_set),
        .read_data    (ram_word[way])
    );

    // The RAM returns the old word when its set was written in the read cycle
    assign way_word[way] = (bypass_valid && bypass_set == l1_set && bypass_way == WAY_W'(way)) ?
        bypass_word : ram_word[way];
  end

  // Decide hits against the flop valid bits and the current epoch
  assign l1_tag = '{layer: l1_lookup.layer, kv_head: l1_lookup.kv_head, block: l1_lookup.block};

  always_comb begin
    hit_data = '{
        v_lines: fill_line[l1_lookup.block[ENTRY_INDEX_W-1:0]].v_lines,
        k_lines: fill_line[l1_lookup.block[ENTRY_INDEX_W-1:0]].k_lines,
        page: fill_line[l1_lookup.block[ENTRY_INDEX_W-1:0]].page,
        format: fill_line[l1_lookup.block[ENTRY_INDEX_W-1:0]].format
    };
    for (int way = 0; way < WAYS; way++) begin
      way_match[way] = way_valid[l1_set][way] && way_seq[l1_set][way] == l1_lookup.seq &&
          way_word[way].tag == l1_tag;
    end
    for (int way = 0; way < WAYS; way++) begin
      if (way_match[way]) begin
        hit_data = way_word[way].data;
      end
    end
  end

  assign cached = |way_match;

  // Answer from the line being installed until the next invalidation, because its entries
  // reach the RAM only as free slots come
  assign fill_match = fill_live && fill_key == sk_walk_key_t
'{
          seq: l1_lookup.seq,
          layer: l1_lookup.layer,
          kv_head: l1_lookup.kv_head,
          line: l1_lookup.block[BLOCK_W-1:ENTRY_INDEX_W]
      }
      && fill_line[l1_lookup.block[ENTRY_INDEX_W-1:0]].valid;
  assign hit = cached || fill_match;

  assign l1_lookup_valid = l1_valid && l1_kind == OP_LOOKUP;

  // Install a fill entry that is not cached yet, preferring a free way
  assign free_way = ~way_valid[l1_set];
  assign install = l1_valid && l1_kind == OP_FILL && !cached && !apply;
  assign install_word = '{tag: l1_tag, data: l1_data};

  always_comb begin
    install_way = victim[l1_set];
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (free_way[way]) begin
        install_way = WAY_W'(way);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bypass_valid <= 1'b0;
    end else begin
      bypass_valid <= install;
    end
  end

  always_ff @(posedge clk) begin
    if (install) begin
      bypass_set  <= l1_set;
      bypass_way  <= install_way;
      bypass_word <= install_word;
    end
  end

  // Update valid bits, sequence tags and victims
  for (genvar set = 0; set < Sets; set++) begin : g_set
    logic installing;

    assign installing = install && l1_set == SetWidth'(set);

    for (genvar way = 0; way < WAYS; way++) begin : g_valid
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          way_valid[set][way] <= 1'b0;
        end else if (installing && install_way == WAY_W'(way)) begin
          way_valid[set][way] <= 1'b1;
        end else if (apply && (apply_all || way_seq[set][way] == apply_seq)) begin
          way_valid[set][way] <= 1'b0;
        end
      end

      always_ff @(posedge clk) begin
        if (installing && install_way == WAY_W'(way)) begin
          way_seq[set][way] <= l1_lookup.seq;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        victim[set] <= '0;
      end else if (installing && &way_valid[set]) begin
        victim[set] <= victim[set] + 1'b1;
      end
    end
  end

  // Queue answers per client
  for (genvar client = 0; client < CLIENTS; client++) begin : g_client_resp
    sk_bt_walker_resp u_resp (
        .clk          (clk),
        .rst_n        (rst_n),
        .alloc        (request_take[client]),
        .alloc_slot   (alloc_slot[client]),
        .space        (request_space[client]),
        .lookup_valid (l1_lookup_valid && l1_client == 1'(client)),
        .lookup_slot  (l1_slot),
        .lookup_hit   (hit),
        .lookup_entry (bte_from_data(hit_data)),
        .lookup_walk  (miss_walk),
        .lookup_offset(l1_lookup.block[ENTRY_INDEX_W-1:0]),
        .lookup_final (miss_final),
        .epoch        (epoch),
        .commit_valid (commit_valid),
        .commit_walk  (commit_walk),
        .commit_stale (commit_stale),
        .commit_error (commit_error),
        .commit_line  (commit_line),
        .answered     (answered[client]),
        .rewalk       (rewalk[client]),
        .rsp_valid    (answer_valid[client]),
        .rsp_answer   (answer[client])
    );
  end

  assign xlat_fetch.rsp_valid = answer_valid[CLIENT_FETCH];
  assign xlat_fetch.rsp_entry = answer[CLIENT_FETCH].entry;
  assign xlat_fetch.rsp_epoch = answer[CLIENT_FETCH].epoch;
  assign xlat_fetch.rsp_invalid = answer[CLIENT_FETCH].invalid;
  assign xlat_fetch.rsp_bus_error = answer[CLIENT_FETCH].bus_error;
  assign xlat_fetch.epoch = epoch;
  assign xlat_append.rsp_valid = answer_valid[CLIENT_APPEND];
  assign xlat_append.rsp_entry = answer[CLIENT_APPEND].entry;
  assign xlat_append.rsp_epoch = answer[CLIENT_APPEND].epoch;
  assign xlat_append.rsp_invalid = answer[CLIENT_APPEND].invalid;
  assign xlat_append.rsp_bus_error = answer[CLIENT_APPEND].bus_error;
  assign xlat_append.epoch = epoch;

  // Track walks in flight
  sk_bt_walker_walks u_walks (
      .clk(clk),
      .rst_n(rst_n),
      .miss_valid(l1_lookup_valid && !hit),
      .miss_key(
      '{
          seq: l1_lookup.seq,
          layer: l1_lookup.layer,
          kv_head: l1_lookup.kv_head,
          line: l1_lookup.block[BLOCK_W-1:ENTRY_INDEX_W]
      }
      ),
      .miss_bt_addr(l1_lookup.bt_addr),
      .miss_walk(miss_walk),
      .miss_final(miss_final),
      .free_walks(free_walks),
      .inval_apply(apply),
      .line_rd(line_rd),
      .line_ready(line_ready),
      .commit_valid(commit_valid),
      .commit_walk(commit_walk),
      .commit_stale(commit_stale),
      .commit_error(commit_error),
      .commit_key(commit_key),
      .commit_line(commit_line),
      .rewalk(|rewalk)
  );

  // Load the valid entries of a committed line
  assign fill_load = commit_valid && !commit_stale && !commit_error && !apply;

  always_comb begin
    fill_pending_next = fill_pending;
    if (fill_take) begin
      fill_pending_next = fill_pending & ~fill_pick;
    end
    if (fill_load) begin
      for (int entry = 0; entry < BTE_PER_LINE; entry++) begin
        fill_pending_next[entry] = commit_line[entry].valid;
      end
    end
    if (apply) begin
      fill_pending_next = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_pending <= '0;
      fill_live <= 1'b0;
      line_ready <= 1'b0;
    end else begin
      fill_pending <= fill_pending_next;
      fill_live <= (fill_live || fill_load) && !apply;
      line_ready <= fill_pending_next == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_load) begin
      fill_key  <= commit_key;
      fill_line <= commit_line;
    end
  end

  // Count translations and run the fence
  assign release_valid = {xlat_append.release_valid, xlat_fetch.release_valid};
  assign release_epoch[CLIENT_FETCH] = xlat_fetch.release_epoch;
  assign release_epoch[CLIENT_APPEND] = xlat_append.release_epoch;
  assign handed_over = (PENDING_W + 2)'(l1_lookup_valid && hit) +
      (PENDING_W + 2)'(answered[CLIENT_FETCH]) + (PENDING_W + 2)'(answered[CLIENT_APPEND]);

  sk_bt_walker_fence u_fence (
      .clk          (clk),
      .rst_n        (rst_n),
      .inval        (inval),
      .handed_over  (handed_over),
      .release_valid(release_valid),
      .release_epoch(release_epoch),
      .epoch        (epoch),
      .apply        (apply),
      .apply_all    (apply_all),
      .apply_seq    (apply_seq),
      .fence_done   (stat.fence_done),
      .fence_cycles (stat.fence_cycles)
  );

  // Pulse hit and miss counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.btc_hit  <= 1'b0;
      stat.btc_miss <= 1'b0;
    end else begin
      stat.btc_hit  <= l1_lookup_valid && hit;
      stat.btc_miss <= l1_lookup_valid && !hit;
    end
  end

endmodule
