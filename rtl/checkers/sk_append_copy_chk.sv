// Append and page copy checker

module sk_append_copy_chk
  import sk_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       cmd_valid,
    input logic                       cmd_ready,
    input logic                       cmd_compress,
    input sk_head_dim_e               cmd_head_dim,
    input sk_page_e                   cmd_page,
    input logic                       new_req_valid,
    input logic                       new_req_ready,
    input logic         [ ADDR_W-1:0] new_req_addr,
    input logic         [BEATS_W-1:0] new_req_beats,
    input logic                       copy_req_valid,
    input logic                       copy_req_ready,
    input logic         [ ADDR_W-1:0] copy_req_addr,
    input logic         [BEATS_W-1:0] copy_req_beats,
    input logic                       xlat_req_valid,
    input logic                       xlat_req_ready,
    input logic         [BLOCK_W-1:0] xlat_req_block,
    input logic                       xlat_rsp_valid,
    input logic                       xlat_rsp_usable,
    input logic         [EPOCH_W-1:0] xlat_rsp_epoch,
    input logic                       xlat_tracked,
    input logic                       release_valid,
    input logic         [EPOCH_W-1:0] release_epoch,
    input logic                       append_aw_valid,
    input logic                       append_aw_ready,
    input logic         [ ADDR_W-1:0] append_aw_addr,
    input logic         [BEATS_W-1:0] append_aw_beats,
    input logic                       append_w_valid,
    input logic                       append_w_ready,
    input logic         [ DATA_W-1:0] append_w_data,
    input logic                       append_w_last,
    input logic                       append_b_valid,
    input logic                       append_b_tracked,
    input logic                       copy_aw_valid,
    input logic                       copy_aw_ready,
    input logic         [ ADDR_W-1:0] copy_aw_addr,
    input logic         [BEATS_W-1:0] copy_aw_beats,
    input logic                       copy_w_valid,
    input logic                       copy_w_ready,
    input logic         [ DATA_W-1:0] copy_w_data,
    input logic                       copy_w_last,
    input logic                       copy_cancel
);

  default clocking @(posedge clk);
  endclocking

  // Stay quiet until the first reset
  // A clock rising from X at time 0 is an edge, and the random state before
  // reset would otherwise break the assertions on it.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  default disable iff (!rst_n || !reset_seen);

  // Check handshakes
  sk_handshake_chk #(
      .WIDTH(ADDR_W + BEATS_W)
  ) u_new_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(new_req_valid),
      .ready(new_req_ready),
      .data ({new_req_addr, new_req_beats})
  );

  sk_handshake_chk #(
      .WIDTH(ADDR_W + BEATS_W)
  ) u_copy_read_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(copy_req_valid),
      .ready(copy_req_ready),
      .data ({copy_req_addr, copy_req_beats})
  );

  sk_handshake_chk #(
      .WIDTH(BLOCK_W)
  ) u_xlat_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(xlat_req_valid),
      .ready(xlat_req_ready),
      .data (xlat_req_block)
  );

  sk_handshake_chk #(
      .WIDTH(ADDR_W + BEATS_W)
  ) u_append_aw_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(append_aw_valid),
      .ready(append_aw_ready),
      .data ({append_aw_addr, append_aw_beats})
  );

  sk_handshake_chk #(
      .WIDTH(DATA_W + 1)
  ) u_append_w_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(append_w_valid),
      .ready(append_w_ready),
      .data ({append_w_data, append_w_last})
  );

  sk_handshake_chk #(
      .WIDTH(ADDR_W + BEATS_W)
  ) u_copy_aw_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(copy_aw_valid),
      .ready(copy_aw_ready),
      .data ({copy_aw_addr, copy_aw_beats})
  );

  // A failed command clears the beats of its withdrawn bursts from the W slice
  sk_handshake_chk #(
      .WIDTH(DATA_W + 1)
  ) u_copy_w_chk (
      .clk  (clk),
      .rst_n(rst_n && !copy_cancel),
      .valid(copy_w_valid),
      .ready(copy_w_ready),
      .data ({copy_w_data, copy_w_last})
  );

  sk_handshake_chk #(
      .WIDTH(1)
  ) u_cmd_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cmd_valid),
      .ready(cmd_ready),
      .data (cmd_compress)
  );

  // Check burst length, alignment and 4 KiB
  function automatic logic legal_burst(logic [11:0] address, logic [BEATS_W-1:0] beats);
    return beats != '0 && beats <= BEATS_W'(MAX_BURST_BEATS) && address[LINE_SHIFT-1:0] == '0 &&
        13'(address[11:LINE_SHIFT]) + 13'(beats) <= 13'd64;
  endfunction

  assert_new_burst :
  assert property (new_req_valid |-> legal_burst(new_req_addr[11:0], new_req_beats))
  else $error("new-row read burst is illegal");

  assert_copy_burst :
  assert property (copy_req_valid |-> legal_burst(copy_req_addr[11:0], copy_req_beats))
  else $error("copy read burst is illegal");

  assert_append_burst :
  assert property (append_aw_valid |-> legal_burst(append_aw_addr[11:0], append_aw_beats))
  else $error("append write burst is illegal");

  assert_copy_write_burst :
  assert property (copy_aw_valid |-> legal_burst(copy_aw_addr[11:0], copy_aw_beats))
  else $error("copy write burst is illegal");

  // Check compress codes
  assert_compress_codes :
  assert property (cmd_valid && cmd_compress |-> cmd_head_dim != HD_RSVD && cmd_page != PG_RSVD)
  else $error("compress command with a reserved code");

  // Match responses to requests
  assert_xlat_tracked :
  assert property (xlat_rsp_valid |-> xlat_tracked)
  else $error("translation response without a request");

  assert_b_tracked :
  assert property (append_b_valid |-> append_b_tracked)
  else $error("append write response without a burst");

  // Count held translations per epoch
  logic [7:0] held_count[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_count[0] <= '0;
      held_count[1] <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        held_count[e] <= held_count[e] +
            8'(xlat_rsp_valid && xlat_rsp_usable && xlat_rsp_epoch == EPOCH_W'(e)) -
            8'(release_valid && release_epoch == EPOCH_W'(e));
      end
    end
  end

  assert_release_held :
  assert property (release_valid |-> held_count[release_epoch] != '0 ||
      (xlat_rsp_valid && xlat_rsp_usable && xlat_rsp_epoch == release_epoch))
  else $error("release of a translation that is not held");

  // Bound write burst lengths
  logic [BEATS_W-1:0] append_beats_seen;
  logic [BEATS_W-1:0] copy_beats_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      append_beats_seen <= '0;
      copy_beats_seen   <= '0;
    end else begin
      if (append_w_valid && append_w_ready) begin
        append_beats_seen <= append_w_last ? '0 : append_beats_seen + 1'b1;
      end
      if (copy_w_valid && copy_w_ready) begin
        copy_beats_seen <= copy_w_last ? '0 : copy_beats_seen + 1'b1;
      end
    end
  end

  assert_append_w_length :
  assert property (append_w_valid |-> append_beats_seen < BEATS_W'(MAX_BURST_BEATS))
  else $error("append write burst longer than 64 beats");

  assert_copy_w_length :
  assert property (copy_w_valid |-> copy_beats_seen < BEATS_W'(MAX_BURST_BEATS))
  else $error("copy write burst longer than 64 beats");

endmodule
