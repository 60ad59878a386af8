// Page copy and compress

module sk_append_copy_copy
  import sk_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                  [ADDR_W-1:0] kv_base,
    input  logic                  [       5:0] frame_shift,
           sk_cmd_if.sink                      cmd,
           sk_rd_if.client                     copy_rd,
           sk_wr_if.cancel_client              wr_copy,
    output logic                               ev_valid,
    output logic                  [ JOB_W-1:0] ev_job,
    output sk_status_e                         ev_status,
    output logic                  [      63:0] ev_data,
    input  logic                               ev_taken
);

  localparam int Planes = 2;
  localparam int PassIndexWidth = 2;
  localparam int RawShiftBase = 5;
  localparam int StepsWidth = 10;

  typedef enum logic [2:0] {
    COPY_IDLE,
    COPY_BASE,
    COPY_RUN,
    COPY_STOP,
    COPY_CLEAR,
    COPY_REPORT
  } copy_state_e;

  copy_state_e               state;
  logic                      accept;
  logic        [  JOB_W-1:0] job;
  logic                      compress;
  logic        [ PAGE_W-1:0] src_page;
  logic        [ PAGE_W-1:0] dst_page;
  logic        [LINES_W-1:0] copy_lines     [Planes];
  logic        [LINES_W-1:0] raw_lines;
  logic        [ ADDR_W-1:0] src_base;
  logic        [ ADDR_W-1:0] dst_base;
  logic        [ ADDR_W-1:0] half_frame;
  logic                      fallback;
  logic                      encode;
  logic                      phase_done;
  sk_status_e                status;
  logic                      failed;
  logic                      quiet;
  logic                      datapath_clear;
  logic                      datapath_rst_n;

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

  // A raw plane is 2PD bytes, so 2^(5 + page code + head dimension code) lines.
  always_ff @(posedge clk) begin
    if (accept) begin
      job <= cmd.job;
      compress <= cmd.compress;
      src_page <= cmd.src_page;
      dst_page <= cmd.dst_page;
      copy_lines[0] <= cmd.k_lines;
      copy_lines[1] <= cmd.v_lines;
      raw_lines <= LINES_W'(1) << (RawShiftBase + 32'(cmd.page) + 32'(cmd.head_dim));
    end
    if (state == COPY_BASE) begin
      src_base <= kv_base + (ADDR_W'(src_page) << frame_shift);
      dst_base <= kv_base + (ADDR_W'(dst_page) << frame_shift);
    end
  end

  assign encode = compress && !fallback;

  // Pass geometry, K plane first
  function automatic logic [LINES_W-1:0] plane_lines(logic plane);
    return compress ? raw_lines : copy_lines[plane];
  endfunction

  function automatic logic [ADDR_W-1:0] plane_offset(logic plane);
    return plane ? half_frame : '0;
  endfunction

  // Issue the reads of each plane
  logic [PassIndexWidth-1:0] read_index;
  logic                      read_start;
  logic                      read_issuing;
  logic                      read_valid;
  logic [        DATA_W-1:0] read_data;
  logic                      read_pop;
  logic                      read_error;
  logic                      read_idle;
  logic                      read_quiet;

  assign read_start = state == COPY_RUN && !failed && read_index < PassIndexWidth'(Planes) &&
      !read_issuing;

  always_ff @(posedge clk) begin
    if (!rst_n || state == COPY_BASE || (state == COPY_RUN && phase_done)) begin
      read_index <= '0;
    end else if (read_start) begin
      read_index <= read_index + 1'b1;
    end
  end

  sk_append_copy_read u_read (
      .clk       (clk),
      .rst_n     (datapath_rst_n),
      .pass_start(read_start),
      .pass_addr (src_base + plane_offset(read_index[0])),
      .pass_lines(plane_lines(read_index[0])),
      .stop      (failed),
      .issuing   (read_issuing),
      .copy_rd   (copy_rd),
      .out_valid (read_valid),
      .out_ready (read_pop),
      .out_data  (read_data),
      .error     (read_error),
      .idle      (read_idle),
      .quiet     (read_quiet)
  );

  // Move each plane to the writer, through the encoder when compressing
  logic [PassIndexWidth-1:0] move_index;
  logic                      move_active;
  logic                      move_start;
  logic                      move_skip;
  logic                      move_end;
  logic [       LINES_W-1:0] move_left;
  logic                      move_take;
  logic                      move_ready;
  logic                      write_busy;
  logic [       LINES_W-1:0] write_lines;
  logic                      write_overflow;
  logic                      write_valid;
  logic                      write_ready;
  logic [        DATA_W-1:0] write_data;
  logic                      write_last;
  logic                      write_error;
  logic                      write_idle;
  logic                      write_quiet;
  logic                      encoder_in_ready;
  logic                      encoder_out_valid;
  logic [        DATA_W-1:0] encoder_out_data;
  logic                      encoder_out_last;
  // The writer counts the stream lines itself, and the checker compares the two counts.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [       LINES_W-1:0] encoder_out_lines;
  /* verilator lint_on UNUSEDSIGNAL */

  assign move_skip = plane_lines(move_index[0]) == '0;
  assign move_start = state == COPY_RUN && !failed && move_index < PassIndexWidth'(Planes) &&
      !move_active && !move_skip;
  assign move_end = move_active && !write_busy;

  always_ff @(posedge clk) begin
    if (!datapath_rst_n) begin
      move_active <= 1'b0;
    end else if (move_start) begin
      move_active <= 1'b1;
    end else if (move_end) begin
      move_active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || state == COPY_BASE || (state == COPY_RUN && phase_done)) begin
      move_index <= '0;
    end else if (move_end || (state == COPY_RUN && move_index < PassIndexWidth'(Planes) &&
                              !move_active && move_skip)) begin
      move_index <= move_index + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (move_start) begin
      move_left <= plane_lines(move_index[0]);
    end else if (move_take) begin
      move_left <= move_left - 1'b1;
    end
  end

  assign move_ready = move_left != '0 && move_active;
  assign read_pop   = move_ready && (encode ? encoder_in_ready : write_ready);
  assign move_take  = read_valid && read_pop;

  sk_compress_encoder u_encoder (
      .clk        (clk),
      .rst_n      (datapath_rst_n),
      .start      (move_start && encode),
      .start_steps(StepsWidth'(plane_lines(move_index[0]))),
      .in_valid   (read_valid && move_ready && encode),
      .in_ready   (encoder_in_ready),
      .in_data    (read_data),
      .out_valid  (encoder_out_valid),
      .out_ready  (write_ready && encode),
      .out_data   (encoder_out_data),
      .out_last   (encoder_out_last),
      .out_lines  (encoder_out_lines)
  );

  always_comb begin
    if (encode) begin
      write_valid = encoder_out_valid;
      write_data  = encoder_out_data;
      write_last  = encoder_out_last;
    end else begin
      write_valid = read_valid && move_ready;
      write_data  = read_data;
      write_last  = move_left == LINES_W'(1);
    end
  end

  sk_append_copy_write u_write (
      .clk          (clk),
      .rst_n        (datapath_rst_n),
      .pass_start   (move_start),
      .pass_addr    (dst_base + plane_offset(move_index[0])),
      .pass_limit   (plane_lines(move_index[0])),
      .stop         (failed),
      .pass_busy    (write_busy),
      .pass_lines   (write_lines),
      .pass_overflow(write_overflow),
      .in_valid     (write_valid),
      .in_ready     (write_ready),
      .in_data      (write_data),
      .in_last      (write_last),
      .wr_copy      (wr_copy),
      .error        (write_error),
      .idle         (write_idle),
      .quiet        (write_quiet)
  );

  // Keep the stream length of each plane
  logic [LINES_W-1:0] stream_lines[Planes];
  logic               overflow;

  always_ff @(posedge clk) begin
    if (!rst_n || state == COPY_BASE) begin
      overflow <= 1'b0;
    end else if (move_end && encode) begin
      stream_lines[move_index[0]] <= write_lines;
      if (write_overflow) begin
        overflow <= 1'b1;
      end
    end
  end

  // Fall back to raw planes once everything of the compressed pass has landed
  // Waiting for every write response keeps the raw writes behind the stream writes they replace.
  assign phase_done = read_index == PassIndexWidth'(Planes) &&
      move_index == PassIndexWidth'(Planes) && read_idle && write_idle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= COPY_IDLE;
    end else begin
      case (state)
        COPY_IDLE: if (accept) state <= COPY_BASE;
        COPY_BASE: state <= COPY_RUN;
        COPY_RUN: begin
          if (failed) begin
            state <= COPY_STOP;
          end else if (phase_done && !(encode && overflow)) begin
            state <= COPY_REPORT;
          end
        end
        COPY_STOP: if (quiet) state <= COPY_CLEAR;
        COPY_CLEAR: state <= COPY_REPORT;
        default: if (!ev_valid || ev_taken) state <= COPY_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || accept) begin
      fallback <= 1'b0;
    end else if (state == COPY_RUN && !failed && phase_done && encode && overflow) begin
      fallback <= 1'b1;
    end
  end

  // Keep the first error
  always_ff @(posedge clk) begin
    if (accept) begin
      status <= ST_SUCCESS;
    end else if (status == ST_SUCCESS && (read_error || write_error)) begin
      status <= ST_BUS;
    end
  end

  // Stop issuing at the first error
  always_ff @(posedge clk) begin
    if (!rst_n || accept) begin
      failed <= 1'b0;
    end else if (read_error || write_error) begin
      failed <= 1'b1;
    end
  end

  // Wait for every read and write already issued, then clear the datapath
  // The buffers, the encoder and the W path of a stopped command still hold beats that will
  // never be written, so a one-cycle local reset empties them before the next command.
  assign quiet = read_quiet && write_quiet;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      datapath_clear <= 1'b0;
    end else begin
      datapath_clear <= state == COPY_STOP && quiet;
    end
  end

  assign datapath_rst_n = rst_n && !datapath_clear;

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
      if (!failed && encode) begin
        ev_data[27:16] <= stream_lines[1];
        ev_data[15:4]  <= stream_lines[0];
        ev_data[1:0]   <= FMT_COMP;
      end else if (!failed && compress) begin
        ev_data[27:16] <= plane_lines(1'b1);
        ev_data[15:4]  <= plane_lines(1'b0);
        ev_data[1:0]   <= FMT_BF16;
      end
    end
  end

endmodule
