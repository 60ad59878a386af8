// Query load and query RAM

module sk_qo_store_q
  import sk_pkg::*;
#(
    parameter int MAX_HEAD_DIM = 256
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          start_valid,
    input  logic           [   CTX_W-1:0] start_ctx,
    input  sk_job_t                       job        [CONTEXTS],
    input  logic           [CONTEXTS-1:0] stop,
           sk_rd_if.client                q_rd,
           sk_qrd_if.store                q,
    output logic           [CONTEXTS-1:0] loading,
    output logic           [CONTEXTS-1:0] loaded,
    output logic                          error_valid,
    output logic           [   CTX_W-1:0] error_ctx
);

  localparam int SliceBits = $clog2(MAX_HEAD_DIM / SLICE_DIMS);
  localparam int RamDepth = MAX_ROWS * (MAX_HEAD_DIM / SLICE_DIMS);
  localparam int RamAddressWidth = $clog2(RamDepth);
  localparam int LoadBeatsWidth = $clog2(RamDepth + 1);
  localparam int TrackDepth = 8;
  localparam int TrackCountWidth = $clog2(TrackDepth + 1);
  localparam int PageBeats = 4096 / BEAT_BYTES;

  // Queue contexts to load
  logic                          pending_valid;
  logic [             CTX_W-1:0] pending_ctx;
  logic                          pending_pop;
  // Dispatch waits for a free context, so the order FIFO never fills and needs no count.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          pending_in_ready;
  logic [$clog2(CONTEXTS+1)-1:0] pending_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sk_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(CONTEXTS)
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (start_valid),
      .in_ready (pending_in_ready),
      .in_data  (start_ctx),
      .out_valid(pending_valid),
      .out_ready(pending_pop),
      .out_data (pending_ctx),
      .count    (pending_count)
  );

  // Split reads at 64 beats and 4 KiB
  function automatic logic [BEATS_W-1:0] read_beats(logic [11:LINE_SHIFT] line,
                                                    logic [LoadBeatsWidth-1:0] left);
    logic [BEATS_W-1:0] to_boundary;
    to_boundary = BEATS_W'(PageBeats) - BEATS_W'(line);
    return (LoadBeatsWidth'(to_boundary) < left) ? to_boundary : BEATS_W'(left);
  endfunction

  logic                       gen_active;
  logic [          CTX_W-1:0] gen_ctx;
  logic [         ADDR_W-1:0] gen_addr;
  logic [ LoadBeatsWidth-1:0] gen_left;
  logic                       req_take;
  logic [         ADDR_W-1:0] next_addr;
  logic [ LoadBeatsWidth-1:0] next_left;
  logic [ LoadBeatsWidth-1:0] start_beats;
  logic                       track_push;
  logic                       track_pop;
  logic [TrackCountWidth-1:0] track_count;
  logic [TrackCountWidth-1:0] track_count_next;
  logic                       gen_stop;
  logic                       gen_finish;
  logic [       CONTEXTS-1:0] gen_done;

  assign req_take = q_rd.req_valid && q_rd.req_ready;
  assign next_addr = gen_addr + ADDR_W'({q_rd.req_beats, LINE_SHIFT'(0)});
  assign next_left = gen_left - LoadBeatsWidth'(q_rd.req_beats);
  assign track_push = req_take;
  assign track_count_next = track_count + TrackCountWidth'(track_push) -
      TrackCountWidth'(track_pop);

  // Size the load in beats
  always_comb begin
    case (job[pending_ctx].head_dim)
      HD_64:   start_beats = LoadBeatsWidth'(job[pending_ctx].rows) << 1;
      HD_128:  start_beats = LoadBeatsWidth'(job[pending_ctx].rows) << 2;
      default: start_beats = LoadBeatsWidth'(job[pending_ctx].rows) << 3;
    endcase
  end

  // Stop a killed load after the offered request
  // The channel drops the stopped context's reads that have no address yet, and the offered one
  // with them.
  assign gen_stop = gen_active && !q_rd.req_valid && stop[gen_ctx];
  assign gen_finish = gen_active && ((req_take && next_left == '0) || gen_stop);
  assign pending_pop = pending_valid && !gen_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen_active <= 1'b0;
      q_rd.req_valid <= 1'b0;
      q_rd.req_cancel <= '0;
    end else begin
      q_rd.req_cancel <= stop;
      if (pending_pop) begin
        gen_active <= 1'b1;
      end else if (gen_finish) begin
        gen_active <= 1'b0;
      end
      if (gen_active && !gen_finish && !stop[gen_ctx]) begin
        q_rd.req_valid <= (q_rd.req_valid && !req_take) ||
            (track_count_next < TrackCountWidth'(TrackDepth));
      end else if (req_take) begin
        q_rd.req_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pending_pop) begin
      gen_ctx <= pending_ctx;
      gen_addr <= job[pending_ctx].q_addr;
      gen_left <= start_beats;
      q_rd.req_addr <= job[pending_ctx].q_addr;
      q_rd.req_ctx <= pending_ctx;
      q_rd.req_beats <= read_beats(job[pending_ctx].q_addr[11:LINE_SHIFT], start_beats);
    end else if (req_take) begin
      gen_addr <= next_addr;
      gen_left <= next_left;
      q_rd.req_addr <= next_addr;
      q_rd.req_beats <= read_beats(next_addr[11:LINE_SHIFT], next_left);
    end
  end

  // Track issued reads in order
  // Responses only arrive for tracked reads, which the checker asserts.
  /* verilator lint_off UNUSEDSIGNAL */
  logic             track_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CTX_W-1:0] track_ctx;
  // Requests wait for a free entry, so the FIFO's own ready is only checked.
  /* verilator lint_off UNUSEDSIGNAL */
  logic             track_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  sk_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(TrackDepth)
  ) u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (track_push),
      .in_ready (track_in_ready),
      .in_data  (gen_ctx),
      .out_valid(track_valid),
      .out_ready(track_pop),
      .out_data (track_ctx),
      .count    (track_count)
  );

  // Take responses
  logic                       rsp_take;
  logic [      SliceBits-1:0] write_slice[CONTEXTS];
  logic [          ROW_W-1:0] write_row  [CONTEXTS];
  logic [      SliceBits-1:0] slice_last [CONTEXTS];
  logic [TrackCountWidth-1:0] reads_out  [CONTEXTS];
  logic [       CONTEXTS-1:0] error_seen;

  assign rsp_take  = q_rd.rsp_valid && q_rd.rsp_ready;
  assign track_pop = (rsp_take && q_rd.rsp_last) || q_rd.rsp_drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_rd.rsp_ready <= 1'b0;
    end else begin
      q_rd.rsp_ready <= 1'b1;
    end
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    logic start_here;
    logic rsp_here;

    assign start_here = start_valid && start_ctx == CTX_W'(c);
    assign rsp_here   = rsp_take && track_ctx == CTX_W'(c);

    always_comb begin
      case (job[c].head_dim)
        HD_64:   slice_last[c] = SliceBits'(1);
        HD_128:  slice_last[c] = SliceBits'(3);
        default: slice_last[c] = SliceBits'(7);
      endcase
    end

    // Step the write row and slice
    always_ff @(posedge clk) begin
      if (start_here) begin
        write_slice[c] <= '0;
        write_row[c]   <= '0;
      end else if (rsp_here) begin
        if (write_slice[c] == slice_last[c]) begin
          write_slice[c] <= '0;
          write_row[c]   <= write_row[c] + 1'b1;
        end else begin
          write_slice[c] <= write_slice[c] + 1'b1;
        end
      end
    end

    // Track the load
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        reads_out[c] <= '0;
        gen_done[c] <= 1'b1;
        loading[c] <= 1'b0;
        loaded[c] <= 1'b0;
        error_seen[c] <= 1'b0;
      end else begin
        reads_out[c] <= reads_out[c] + TrackCountWidth'(track_push && gen_ctx == CTX_W'(c)) -
            TrackCountWidth'(track_pop && track_ctx == CTX_W'(c));
        if (start_here) begin
          gen_done[c] <= 1'b0;
          loading[c] <= 1'b1;
          loaded[c] <= 1'b0;
          error_seen[c] <= 1'b0;
        end else begin
          if (gen_finish && gen_ctx == CTX_W'(c)) begin
            gen_done[c] <= 1'b1;
          end
          if (loading[c] && gen_done[c] && reads_out[c] == '0) begin
            loading[c] <= 1'b0;
            loaded[c]  <= 1'b1;
          end
          if (rsp_here && q_rd.rsp_error) begin
            error_seen[c] <= 1'b1;
          end
        end
      end
    end
  end

  // Flag the first read error of a load that is not stopped
  // A killed job already has its status, and its table entry may belong to a later job by the
  // time its last query reads return.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_valid <= 1'b0;
    end else begin
      error_valid <= rsp_take && q_rd.rsp_error && !error_seen[track_ctx] && !stop[track_ctx];
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_take) begin
      error_ctx <= track_ctx;
    end
  end

  // Store Q per context
  logic [DATA_W-1:0] ram_read_data[CONTEXTS];
  logic              read_pending;
  logic [ CTX_W-1:0] read_ctx;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ram
    logic                       write_here;
    logic                       read_here;
    logic [RamAddressWidth-1:0] address;

    assign write_here = rsp_take && track_ctx == CTX_W'(c);
    assign read_here = q.rd_enable && q.rd_ctx == CTX_W'(c);
    assign address = write_here ? {write_row[c], write_slice[c]} :
        {q.rd_row, q.rd_slice[SliceBits-1:0]};

    sk_ram_sp #(
        .DEPTH(RamDepth),
        .WIDTH(DATA_W)
    ) u_ram (
        .clk         (clk),
        .enable      (write_here || read_here),
        .write_enable(write_here),
        .address     (address),
        .write_data  (q_rd.rsp_data),
        .read_data   (ram_read_data[c])
    );
  end

  // Register read data, two cycles after the request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
    end else begin
      read_pending <= q.rd_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (q.rd_enable) begin
      read_ctx <= q.rd_ctx;
    end
    if (read_pending) begin
      q.rd_data <= ram_read_data[read_ctx];
    end
  end

endmodule
