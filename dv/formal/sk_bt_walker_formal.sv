// Walker translation proof harness

module sk_bt_walker_formal
  import sk_pkg::*;
  import sk_bt_walker_pkg::*;
#(
    parameter int BTC_ENTRIES = 16,
    // Clients that ask, from the fetch client up, and whether line reads can fail
    parameter int ASKING      = 1,
    parameter bit BUS_ERRORS  = 1'b0,
    // Check the versions handed over, which is proved only to a bounded depth
    parameter bit VERSIONS    = 1'b1
) (
    input logic               clk,
    input logic               rst_n,
    input logic [CLIENTS-1:0] ask,
    input logic [CLIENTS-1:0] ask_seq,
    input logic [CLIENTS-1:0] ask_block,
    input logic               inval_ask,
    input logic               inval_all,
    input logic               inval_seq,
    input logic               rewrite,
    input logic               rewrite_seq,
    input logic               rewrite_block,
    input logic               line_req_ready,
    input logic               line_rsp_valid,
    input logic               line_rsp_error
);

  localparam int Keys = 4;
  localparam int KeyWidth = 2;
  localparam int VersionWidth = 3;
  localparam int Outstanding = 2;
  localparam int CountWidth = 3;
  localparam int TableShift = 12;

  sk_xlat_if xlat[CLIENTS] ();
  sk_inval_if inval ();
  sk_rd_if line_rd ();
  sk_stat_if stat ();

  // Start in reset
  /* verilator lint_off PROCASSINIT */
  logic first_cycle = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // Table contents by version, entries 0 and 1 of line 0 of sequences 0 and 1
  logic [VersionWidth-1:0] version         [Keys];
  logic [VersionWidth-1:0] fenced          [Keys];
  logic [VersionWidth-1:0] asked_version   [Keys];
  logic                    changed;
  logic                    inval_open;
  logic                    inval_cover_all;
  logic                    inval_cover_seq;
  logic [     EPOCH_W-1:0] epoch_seen;

  always_comb begin
    changed = 1'b0;
    for (int key = 0; key < Keys; key++) begin
      if (version[key] != fenced[key]) begin
        changed = 1'b1;
      end
    end
  end

  // Rewrite one entry per invalidation, and only while none is open
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      version <= '{default: '0};
    end else if (rewrite && !changed && !inval_open && !inval.req_valid) begin
      version[{rewrite_seq, rewrite_block}] <= version[{rewrite_seq, rewrite_block}] + 1'b1;
    end
  end

  // Hold an invalidation request until it is taken, and keep it open until done
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inval.req_valid <= 1'b0;
      inval_open <= 1'b0;
      epoch_seen <= '0;
      fenced <= '{default: '0};
    end else begin
      if (inval.req_valid && inval.req_ready) begin
        inval.req_valid <= 1'b0;
        inval_open <= 1'b1;
        inval_cover_all <= inval.req_all;
        inval_cover_seq <= inval.req_seq[0];
        asked_version <= version;
      end else if (!inval.req_valid && !inval_open && inval_ask) begin
        inval.req_valid <= 1'b1;
        inval.req_all   <= inval_all;
        inval.req_seq   <= SEQ_W'(inval_seq);
        inval.req_job   <= '0;
      end
      if (inval.done_valid) begin
        inval_open <= 1'b0;
      end

      // Fence the versions asked for once the epoch flips
      epoch_seen <= xlat[0].epoch;
      if (xlat[0].epoch != epoch_seen) begin
        for (int key = 0; key < Keys; key++) begin
          if (inval_cover_all || inval_cover_seq == key[1]) begin
            fenced[key] <= asked_version[key];
          end
        end
      end
    end
  end

  // Serve line reads in order, entries 0 and 1 valid with their version as page
  logic [CountWidth-1:0] reads_open;
  logic [           3:0] read_seq;
  logic                  read_taken;
  logic                  read_done;
  logic                  read_seq_head;

  assign line_rd.req_ready = line_req_ready;
  assign read_taken = line_rd.req_valid && line_rd.req_ready;
  assign read_done = line_rd.rsp_valid && line_rd.rsp_ready;
  assign line_rd.rsp_valid = line_rsp_valid && reads_open != '0;
  assign line_rd.rsp_error = BUS_ERRORS && line_rsp_error;
  assign line_rd.rsp_last = 1'b1;
  assign line_rd.rsp_drop = 1'b0;
  assign read_seq_head = read_seq[0];

  always_comb begin
    line_rd.rsp_data = '0;
    for (int block = 0; block < 2; block++) begin
      sk_bte_t entry;
      entry = '0;
      entry.valid = 1'b1;
      entry.page = PAGE_W'(version[{read_seq_head, 1'(block)}]);
      line_rd.rsp_data[block*BTE_W+:BTE_W] = entry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open <= '0;
    end else begin
      reads_open <= reads_open + CountWidth'(read_taken) - CountWidth'(read_done);
    end
  end

  always_ff @(posedge clk) begin
    if (read_done) begin
      read_seq <= read_seq >> 1;
    end
    if (read_taken) begin
      read_seq[reads_open[1:0]-2'(read_done)] <= line_rd.req_addr[TableShift];
    end
  end

  // Clients ask for entries of line 0, keep their keys in answer order and release at once
  for (genvar client = 0; client < CLIENTS; client++) begin : g_client
    logic [  KeyWidth-1:0] keys     [Outstanding];
    logic [CountWidth-1:0] open;
    logic                  asked;
    logic                  answered;
    logic [  KeyWidth-1:0] head_key;
    logic [  KeyWidth-1:0] ask_key;

    assign asked = xlat[client].req_valid && xlat[client].req_ready;
    assign answered = xlat[client].rsp_valid;
    assign head_key = keys[0];
    assign ask_key = {xlat[client].req_seq[0], xlat[client].req_block[0]};

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        xlat[client].req_valid <= 1'b0;
      end else if (asked) begin
        xlat[client].req_valid <= 1'b0;
      end else if (!xlat[client].req_valid && ask[client] && client < ASKING &&
                   open < CountWidth'(Outstanding)) begin
        xlat[client].req_valid <= 1'b1;
        xlat[client].req_seq   <= SEQ_W'(ask_seq[client]);
        xlat[client].req_block <= BLOCK_W'(ask_block[client]);
      end
    end

    assign xlat[client].req_layer   = '0;
    assign xlat[client].req_kv_head = '0;
    assign xlat[client].req_bt_addr = ADDR_W'(xlat[client].req_seq[0]) << TableShift;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        open <= '0;
      end else begin
        open <= open + CountWidth'(asked) - CountWidth'(answered);
      end
    end

    always_ff @(posedge clk) begin
      if (answered) begin
        for (int index = 0; index + 1 < Outstanding; index++) begin
          keys[index] <= keys[index+1];
        end
      end
      if (asked) begin
        keys[open-CountWidth'(answered)] <= ask_key;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        xlat[client].release_valid <= 1'b0;
      end else begin
        xlat[client].release_valid <= answered && !xlat[client].rsp_invalid &&
            !xlat[client].rsp_bus_error;
      end
      xlat[client].release_epoch <= xlat[client].rsp_epoch;
    end

    // Hand over no translation that an applied invalidation removed
    always_comb begin
      if (VERSIONS && rst_n && answered && !xlat[client].rsp_invalid && !xlat[client].rsp_bus_error &&
          xlat[client].rsp_epoch == xlat[client].epoch) begin
        assert (xlat[client].rsp_entry.page == PAGE_W'(fenced[head_key]) ||
                xlat[client].rsp_entry.page == PAGE_W'(version[head_key]));
      end
    end
  end

  // Hold the walker state for the induction step
  if (!VERSIONS) begin : g_induction
    localparam logic [1:0] WalkSend = 2'd2;
    localparam logic [1:0] WalkRead = 2'd3;
    localparam logic OpFill = 1'b1;

    logic [WALK_W-1:0] order_walk[WALKS];

    always_comb begin
      for (int position = 0; position < WALKS; position++) begin
        order_walk[position] = u_walker.u_walks.u_order.storage[
            WALK_W'(u_walker.u_walks.u_order.read_pointer + WALK_W'(position))];
      end
    end

    // Check the order FIFO and the walks it names
    always_comb begin
      if (!first_cycle) begin
        assert (u_walker.u_prop_chk.reset_seen);
        assert (int'(u_walker.u_walks.u_order.count) <= WALKS);
        assert (u_walker.u_walks.u_order.write_pointer ==
                WALK_W'(u_walker.u_walks.u_order.read_pointer + WALK_W'(u_walker.u_walks.u_order.count)));
        assert (u_walker.u_walks.u_order.out_valid == (u_walker.u_walks.u_order.count != '0));
        assert (u_walker.u_walks.u_order.full == (int'(u_walker.u_walks.u_order.count) == WALKS));
        assert (int'(reads_open) == int'(u_walker.u_walks.u_order.count));
        assert (u_walker.u_prop_chk.queue_count == u_walker.u_walks.u_order.count);
        if (line_rd.req_valid) begin
          assert (u_walker.u_walks.state[u_walker.u_walks.request_walk] == WalkSend);
        end
        if (u_walker.l1_lookup_valid) begin
          assert (u_walker.free_walks != '0);
        end
        for (int position = 0; position < WALKS; position++) begin
          if (position < int'(u_walker.u_walks.u_order.count)) begin
            assert (u_walker.u_walks.state[order_walk[position]] == WalkRead);
            assert (u_walker.u_prop_chk.queue_seq[position] ==
                    u_walker.u_walks.key[order_walk[position]].seq);
            if (u_walker.u_prop_chk.queue_removed[position]) begin
              assert (u_walker.u_walks.stale[order_walk[position]]);
            end
            for (int other = 0; other < position; other++) begin
              assert (order_walk[other] != order_walk[position]);
            end
          end
        end
      end
    end

    // Check the removed marks against the fill buffer and the cache
    always_comb begin
      if (!first_cycle) begin
        if (u_walker.fill_live || u_walker.fill_pending != '0) begin
          assert (!u_walker.u_prop_chk.fill_removed);
        end
        if (u_walker.l1_valid && u_walker.l1_kind == OpFill) begin
          assert (!u_walker.u_prop_chk.stage_removed);
        end
        for (int set = 0; set < BTC_ENTRIES / WAYS; set++) begin
          for (int way = 0; way < WAYS; way++) begin
            if (u_walker.way_valid[set][way]) begin
              assert (!u_walker.u_prop_chk.word_removed[set][way]);
              assert (u_walker.u_prop_chk.word_seq[set][way] == u_walker.way_seq[set][way]);
            end
          end
        end
      end
    end

    // Check the cache words against the copies the checker keeps
    for (genvar way = 0; way < WAYS; way++) begin : g_word
      always_comb begin
        if (!first_cycle) begin
          for (int set = 0; set < BTC_ENTRIES / WAYS; set++) begin
            if (u_walker.way_valid[set][way]) begin
              assert (u_walker.g_way[way].u_ram.g_flops.storage[set] ==
                      u_walker.u_prop_chk.word_copy[set][way]);
            end
          end
          if (u_walker.l1_valid && u_walker.way_valid[u_walker.l1_set][way]) begin
            assert (u_walker.way_word[way] == u_walker.u_prop_chk.word_copy[u_walker.l1_set][way]);
          end
        end
      end
    end
  end

  sk_bt_walker #(
      .BTC_ENTRIES(BTC_ENTRIES)
  ) u_walker (
      .clk        (clk),
      .rst_n      (rst_n),
      .xlat_fetch (xlat[CLIENT_FETCH]),
      .xlat_append(xlat[CLIENT_APPEND]),
      .inval      (inval),
      .line_rd    (line_rd),
      .stat       (stat)
  );

endmodule
