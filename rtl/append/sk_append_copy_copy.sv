// Page copy

module sk_append_copy_copy
  import sk_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic           [ADDR_W-1:0] kv_base,
    input  logic           [       5:0] frame_shift,
           sk_cmd_if.sink               cmd,
           sk_rd_if.client              copy_rd,
           sk_wr_if.client              wr_copy,
    output logic                        ev_valid,
    output logic           [ JOB_W-1:0] ev_job,
    output sk_status_e                  ev_status,
    output logic           [      63:0] ev_data,
    input  logic                        ev_taken
);

  localparam int PageBeats = 4096 / BEAT_BYTES;
  localparam int BufferDepth = 2 * MAX_BURST_BEATS;
  localparam int BufferCountWidth = $clog2(BufferDepth + 1);
  localparam int BurstDepth = 4;
  localparam int BurstCountWidth = $clog2(BurstDepth + 1);

  typedef enum logic [2:0] {
    COPY_IDLE,
    COPY_BASE,
    COPY_SEGMENT,
    COPY_RUN,
    COPY_REPORT
  } copy_state_e;

  copy_state_e               state;
  logic                      accept;
  logic        [  JOB_W-1:0] job;
  logic        [ PAGE_W-1:0] src_page;
  logic        [ PAGE_W-1:0] dst_page;
  logic        [LINES_W-1:0] k_lines;
  logic        [LINES_W-1:0] v_lines;
  logic        [ ADDR_W-1:0] src_base;
  logic        [ ADDR_W-1:0] dst_base;
  logic        [ ADDR_W-1:0] half_frame;
  sk_status_e                status;
  logic                      finished;

  assign accept = cmd.valid && cmd.ready;
  assign half_frame = ADDR_W'(1) << (frame_shift - 6'd1);

  // Take one command at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd.ready <= 1'b0;
    end else begin
      cmd.ready <= state == COPY_IDLE && !accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      job <= cmd.job;
      src_page <= cmd.src_page;
      dst_page <= cmd.dst_page;
      k_lines <= cmd.k_lines;
      v_lines <= cmd.v_lines;
    end
    if (state == COPY_BASE) begin
      src_base <= kv_base + (ADDR_W'(src_page) << frame_shift);
      dst_base <= kv_base + (ADDR_W'(dst_page) << frame_shift);
    end
  end

  // Read K lines, then V lines
  // Each burst stays within 4 KiB at the source and at the destination.
  logic                        segment;
  logic [          ADDR_W-1:0] src_addr;
  logic [          ADDR_W-1:0] dst_addr;
  logic [         LINES_W-1:0] left;
  logic [         BEATS_W-1:0] beats;
  logic [         BEATS_W-1:0] src_room;
  logic [         BEATS_W-1:0] dst_room;
  logic [         BEATS_W-1:0] room;
  logic                        read_take;
  logic                        read_offer;
  logic                        reads_done;
  logic [BufferCountWidth-1:0] reserved;
  logic [ BurstCountWidth-1:0] bursts_open;
  logic [BufferCountWidth-1:0] read_out;

  assign read_take = copy_rd.req_valid && copy_rd.req_ready;
  assign src_room = BEATS_W'(PageBeats) - BEATS_W'(src_addr[11:LINE_SHIFT]);
  assign dst_room = BEATS_W'(PageBeats) - BEATS_W'(dst_addr[11:LINE_SHIFT]);
  assign room = (src_room < dst_room) ? src_room : dst_room;
  assign beats = (LINES_W'(room) < left) ? room : BEATS_W'(left);
  assign reads_done = state == COPY_RUN && left == '0 && segment;
  assign read_offer = state == COPY_RUN && left != '0 && (!copy_rd.req_valid || read_take) &&
      32'(reserved) + 32'(beats) <= BufferDepth && bursts_open < BurstCountWidth'(BurstDepth);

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
    if (state == COPY_SEGMENT) begin
      src_addr <= segment ? src_base + half_frame : src_base;
      dst_addr <= segment ? dst_base + half_frame : dst_base;
      left <= segment ? v_lines : k_lines;
    end else if (read_offer) begin
      copy_rd.req_addr <= src_addr;
      copy_rd.req_beats <= beats;
      src_addr <= src_addr + ADDR_W'({beats, LINE_SHIFT'(0)});
      dst_addr <= dst_addr + ADDR_W'({beats, LINE_SHIFT'(0)});
      left <= left - LINES_W'(beats);
    end
  end

  // Queue write bursts in issue order
  typedef struct packed {
    logic [ADDR_W-1:0]  addr;
    logic [BEATS_W-1:0] beats;
  } burst_t;

  burst_t burst_in;
  burst_t burst_head;
  logic burst_valid;
  logic burst_pop;
  // The open-burst count keeps both burst FIFOs from overflowing.
  /* verilator lint_off UNUSEDSIGNAL */
  logic burst_in_ready;
  logic [BurstCountWidth-1:0] burst_count;
  logic length_in_ready;
  logic [BurstCountWidth-1:0] length_count;
  logic data_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (read_offer) begin
      burst_in <= '{addr: dst_addr, beats: beats};
    end
  end

  sk_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(BurstDepth)
  ) u_bursts (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_take),
      .in_ready (burst_in_ready),
      .in_data  (burst_in),
      .out_valid(burst_valid),
      .out_ready(burst_pop),
      .out_data (burst_head),
      .count    (burst_count)
  );

  // Buffer read data
  logic                        rsp_take;
  logic                        data_valid;
  logic                        data_pop;
  logic [          DATA_W-1:0] data_head;
  logic [BufferCountWidth-1:0] data_count;
  logic [BufferCountWidth-1:0] unclaimed;

  assign rsp_take = copy_rd.rsp_valid && copy_rd.rsp_ready;

  sk_fifo_ram #(
      .WIDTH(DATA_W),
      .DEPTH(BufferDepth)
  ) u_data (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp_take),
      .in_ready (data_in_ready),
      .in_data  (copy_rd.rsp_data),
      .out_valid(data_valid),
      .out_ready(data_pop),
      .out_data (data_head),
      .count    (data_count)
  );

  // Offer a write burst once its data is buffered
  logic aw_take;
  logic aw_offer;

  assign aw_take = wr_copy.aw_valid && wr_copy.aw_ready;
  assign aw_offer = burst_valid && (!wr_copy.aw_valid || aw_take) &&
      unclaimed >= BufferCountWidth'(burst_head.beats);
  assign burst_pop = aw_offer;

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
    if (aw_offer) begin
      wr_copy.aw_addr  <= burst_head.addr;
      wr_copy.aw_beats <= burst_head.beats;
    end
  end

  // Send write data after the accepted address
  logic               length_valid;
  logic [BEATS_W-1:0] length_head;
  logic               length_pop;
  logic [BEATS_W-1:0] w_beat;
  logic               w_push;
  logic               w_slice_ready;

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

  // Account for buffer space
  // Space is reserved from the read offer to the write beat and claimed at the write offer.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
      unclaimed <= '0;
      bursts_open <= '0;
      read_out <= '0;
    end else begin
      reserved <= reserved + (read_offer ? BufferCountWidth'(beats) : '0) -
          BufferCountWidth'(w_push);
      unclaimed <= unclaimed + BufferCountWidth'(rsp_take) -
          (aw_offer ? BufferCountWidth'(burst_head.beats) : '0);
      bursts_open <= bursts_open + BurstCountWidth'(read_offer) - BurstCountWidth'(wr_copy.b_valid);
      read_out <= read_out + (read_take ? BufferCountWidth'(copy_rd.req_beats) : '0) -
          BufferCountWidth'(rsp_take);
    end
  end

  // Keep the first error
  always_ff @(posedge clk) begin
    if (accept) begin
      status <= cmd.compress ? ST_FORMAT : ST_SUCCESS;
    end else if (status == ST_SUCCESS && ((rsp_take && copy_rd.rsp_error) ||
                                          (wr_copy.b_valid && wr_copy.b_error))) begin
      status <= ST_BUS;
    end
  end

  // Sequence the command
  assign finished = reads_done && !copy_rd.req_valid && read_out == '0 && bursts_open == '0 &&
      !wr_copy.aw_valid && data_count == '0 && !wr_copy.w_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state   <= COPY_IDLE;
      segment <= 1'b0;
    end else begin
      case (state)
        COPY_IDLE: begin
          if (accept) begin
            state <= cmd.compress ? COPY_REPORT : COPY_BASE;
          end
        end
        COPY_BASE: begin
          segment <= 1'b0;
          state   <= COPY_SEGMENT;
        end
        COPY_SEGMENT: state <= COPY_RUN;
        COPY_RUN: begin
          if (left == '0 && !segment && !read_offer) begin
            segment <= 1'b1;
            state   <= COPY_SEGMENT;
          end else if (finished) begin
            state <= COPY_REPORT;
          end
        end
        default: begin
          if (!ev_valid || ev_taken) begin
            state <= COPY_IDLE;
          end
        end
      endcase
    end
  end

  // Report completion
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_valid <= 1'b0;
    end else if (!ev_valid || ev_taken) begin
      ev_valid <= state == COPY_REPORT;
    end
  end

  always_ff @(posedge clk) begin
    if (!ev_valid || ev_taken) begin
      ev_job <= job;
      ev_status <= status;
      ev_data <= '0;
      if (status != ST_FORMAT) begin
        ev_data[27:16] <= v_lines;
        ev_data[15:4]  <= k_lines;
        ev_data[1:0]   <= FMT_BF16;
      end
    end
  end

endmodule
