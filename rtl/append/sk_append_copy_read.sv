// Plane reads for copy and compress

module sk_append_copy_read
  import sk_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         pass_start,
    input  logic           [ ADDR_W-1:0] pass_addr,
    input  logic           [LINES_W-1:0] pass_lines,
    input  logic                         stop,
    output logic                         issuing,
           sk_rd_if.client               copy_rd,
    output logic                         out_valid,
    input  logic                         out_ready,
    output logic           [ DATA_W-1:0] out_data,
    output logic                         error,
    output logic                         idle,
    output logic                         quiet
);

  localparam int PageBeats = 4096 / BEAT_BYTES;
  localparam int BufferDepth = 2 * MAX_BURST_BEATS;
  localparam int BufferCountWidth = $clog2(BufferDepth + 1);

  logic [          ADDR_W-1:0] addr;
  logic [         LINES_W-1:0] left;
  logic [         BEATS_W-1:0] room;
  logic [         BEATS_W-1:0] beats;
  logic                        read_take;
  logic                        read_offer;
  logic                        rsp_take;
  logic                        pop;
  logic [BufferCountWidth-1:0] reserved;
  logic [BufferCountWidth-1:0] read_out;
  logic [BufferCountWidth-1:0] requests_open;
  logic [BufferCountWidth-1:0] data_count;
  // Reads wait for reserved buffer space, so the buffer always takes a returning beat.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        data_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign read_take = copy_rd.req_valid && copy_rd.req_ready;
  assign rsp_take = copy_rd.rsp_valid && copy_rd.rsp_ready;
  assign pop = out_valid && out_ready;

  // Split at 64 beats and 4 KiB
  assign room = BEATS_W'(PageBeats) - BEATS_W'(addr[11:LINE_SHIFT]);
  assign beats = (LINES_W'(room) < left) ? room : BEATS_W'(left);
  assign read_offer = left != '0 && !stop && (!copy_rd.req_valid || read_take) &&
      32'(reserved) + 32'(beats) <= BufferDepth;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_rd.req_valid <= 1'b0;
      copy_rd.rsp_ready <= 1'b0;
    end else begin
      copy_rd.rsp_ready <= 1'b1;
      if (read_offer) begin
        copy_rd.req_valid <= 1'b1;
      end else if (read_take) begin
        copy_rd.req_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left <= '0;
    end else if (pass_start) begin
      left <= pass_lines;
    end else if (read_offer) begin
      left <= left - LINES_W'(beats);
    end
  end

  always_ff @(posedge clk) begin
    if (pass_start) begin
      addr <= pass_addr;
    end else if (read_offer) begin
      addr <= addr + ADDR_W'({beats, LINE_SHIFT'(0)});
      copy_rd.req_addr <= addr;
      copy_rd.req_beats <= beats;
    end
  end

  assign issuing = left != '0;

  // Cancel the reads still waiting for AR once the command has failed
  assign copy_rd.req_ctx = '0;
  assign copy_rd.req_cancel = {CONTEXTS{stop}};

  // Reserve space from the offer until the beat leaves
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
      read_out <= '0;
    end else begin
      reserved <= reserved + (read_offer ? BufferCountWidth'(beats) : '0) - BufferCountWidth'(pop);
      read_out <= read_out + (read_take ? BufferCountWidth'(copy_rd.req_beats) : '0) -
          BufferCountWidth'(rsp_take);
    end
  end

  // Count reads until their last beat or their drop
  // A dropped read returns none of the beats reserved for it, so only the request count settles.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      requests_open <= '0;
    end else begin
      requests_open <= requests_open + BufferCountWidth'(read_take) -
          BufferCountWidth'(rsp_take && copy_rd.rsp_last) - BufferCountWidth'(copy_rd.rsp_drop);
    end
  end

  // Buffer returning beats
  sk_fifo_ram #(
      .WIDTH(DATA_W),
      .DEPTH(BufferDepth)
  ) u_data (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp_take),
      .in_ready (data_in_ready),
      .in_data  (copy_rd.rsp_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (data_count)
  );

  assign error = rsp_take && copy_rd.rsp_error;
  assign idle  = !issuing && !copy_rd.req_valid && read_out == '0 && data_count == '0;
  assign quiet = !copy_rd.req_valid && requests_open == '0;

endmodule
