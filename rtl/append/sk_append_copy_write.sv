// Plane writes for copy and compress

module sk_append_copy_write
  import sk_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                pass_start,
    input  logic                  [ ADDR_W-1:0] pass_addr,
    input  logic                  [LINES_W-1:0] pass_limit,
    input  logic                                stop,
    output logic                                pass_busy,
    output logic                  [LINES_W-1:0] pass_lines,
    output logic                                pass_overflow,
    input  logic                                in_valid,
    output logic                                in_ready,
    input  logic                  [ DATA_W-1:0] in_data,
    input  logic                                in_last,
           sk_wr_if.cancel_client               wr_copy,
    output logic                                error,
    output logic                                idle,
    output logic                                quiet
);

  localparam int PageBeats = 4096 / BEAT_BYTES;
  localparam int BufferDepth = 64;
  localparam int BufferCountWidth = $clog2(BufferDepth + 1);
  localparam int BurstCap = 32;
  localparam int BurstDepth = 4;
  localparam int BurstCountWidth = $clog2(BurstDepth + 1);

  logic                        accept;
  logic                        push;
  logic                        drop;
  logic                        input_ended;
  logic [          ADDR_W-1:0] addr;
  logic [         LINES_W-1:0] limit;
  logic [BufferCountWidth-1:0] data_count;
  logic [BufferCountWidth-1:0] unclaimed;
  logic [ BurstCountWidth-1:0] bursts_open;

  // Take beats up to the limit and drop the rest
  // Ready depends on registered counts only, to keep the path from the W channel short.
  assign drop = pass_lines >= limit;
  assign in_ready = pass_busy && !input_ended && !stop &&
      (drop || data_count < BufferCountWidth'(BufferDepth));
  assign accept = in_valid && in_ready;
  assign push = accept && !drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_busy <= 1'b0;
    end else if (pass_start) begin
      pass_busy <= 1'b1;
    end else if (input_ended && unclaimed == '0) begin
      pass_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_start) begin
      limit <= pass_limit;
      input_ended <= 1'b0;
      pass_lines <= '0;
      pass_overflow <= 1'b0;
    end else if (accept) begin
      input_ended <= in_last;
      pass_lines  <= pass_lines + 1'b1;
      if (drop) begin
        pass_overflow <= 1'b1;
      end
    end
  end

  // Buffer beats for whole bursts
  logic              data_valid;
  logic              data_pop;
  logic [DATA_W-1:0] data_head;
  // The ready above admits a beat only below the depth.
  /* verilator lint_off UNUSEDSIGNAL */
  logic              data_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  sk_fifo_ram #(
      .WIDTH(DATA_W),
      .DEPTH(BufferDepth)
  ) u_data (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (data_in_ready),
      .in_data  (in_data),
      .out_valid(data_valid),
      .out_ready(data_pop),
      .out_data (data_head),
      .count    (data_count)
  );

  // Offer a burst once its beats are buffered
  // A burst stops at 32 beats and at 4 KiB, and the end of the input flushes the rest.
  logic               aw_take;
  logic               aw_offer;
  logic [BEATS_W-1:0] to_boundary;
  logic [BEATS_W-1:0] want;
  logic [BEATS_W-1:0] burst_beats;
  logic               full_burst;

  assign aw_take = wr_copy.aw_valid && wr_copy.aw_ready;
  assign to_boundary = BEATS_W'(PageBeats) - BEATS_W'(addr[11:LINE_SHIFT]);
  assign want = (to_boundary < BEATS_W'(BurstCap)) ? to_boundary : BEATS_W'(BurstCap);
  assign full_burst = unclaimed >= BufferCountWidth'(want);
  assign burst_beats = full_burst ? want : BEATS_W'(unclaimed);
  assign aw_offer = pass_busy && !stop && (!wr_copy.aw_valid || aw_take) &&
      bursts_open < BurstCountWidth'(BurstDepth) &&
      (full_burst || (input_ended && unclaimed != '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_copy.aw_valid <= 1'b0;
    end else if (aw_offer) begin
      wr_copy.aw_valid <= 1'b1;
    end else if (aw_take) begin
      wr_copy.aw_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_start) begin
      addr <= pass_addr;
    end else if (aw_offer) begin
      addr <= addr + ADDR_W'({burst_beats, LINE_SHIFT'(0)});
      wr_copy.aw_addr <= addr;
      wr_copy.aw_beats <= burst_beats;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unclaimed   <= '0;
      bursts_open <= '0;
    end else begin
      unclaimed <= unclaimed + BufferCountWidth'(push) -
          (aw_offer ? BufferCountWidth'(burst_beats) : '0);
      bursts_open <= bursts_open + BurstCountWidth'(aw_offer) - BurstCountWidth'(wr_copy.b_valid) -
          BurstCountWidth'(wr_copy.aw_drop);
    end
  end

  // Send write data after the accepted address
  logic                       length_valid;
  logic [        BEATS_W-1:0] length_head;
  logic                       length_pop;
  logic [        BEATS_W-1:0] w_beat;
  logic                       w_push;
  logic                       w_slice_ready;
  // The open-burst count keeps the length FIFO from overflowing.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       length_in_ready;
  logic [BurstCountWidth-1:0] length_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sk_fifo #(
      .WIDTH(BEATS_W),
      .DEPTH(BurstDepth)
  ) u_lengths (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_take),
      .in_ready (length_in_ready),
      .in_data  (wr_copy.aw_beats),
      .out_valid(length_valid),
      .out_ready(length_pop),
      .out_data (length_head),
      .count    (length_count)
  );

  assign w_push = data_valid && length_valid && w_slice_ready;
  assign data_pop = w_push;
  assign length_pop = w_push && w_beat == length_head - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_beat <= '0;
    end else if (length_pop) begin
      w_beat <= '0;
    end else if (w_push) begin
      w_beat <= w_beat + 1'b1;
    end
  end

  sk_reg_slice #(
      .WIDTH(DATA_W + 1)
  ) u_w_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (data_valid && length_valid),
      .in_ready (w_slice_ready),
      .in_data  ({data_head, length_pop}),
      .out_valid(wr_copy.w_valid),
      .out_ready(wr_copy.w_ready),
      .out_data ({wr_copy.w_data, wr_copy.w_last})
  );

  assign wr_copy.w_strb = '1;

  // Withdraw the bursts still waiting in the arbiter once the command has failed
  // The beats of a withdrawn burst stay behind in the buffer and the W slice until the local
  // reset of the failed command clears them.
  assign wr_copy.aw_cancel = stop;

  assign error = wr_copy.b_valid && wr_copy.b_error;
  assign idle = !pass_busy && bursts_open == '0;
  assign quiet = bursts_open == '0;

endmodule
