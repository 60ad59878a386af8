// New row reads into the forward buffer

module sk_append_copy_fill
  import sk_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              setup,
    input  logic           [       CTX_W-1:0] ctx,
    input  logic           [      ADDR_W-1:0] new_addr,
    input  logic           [             4:0] new_rows,
    input  logic           [             1:0] row_shift_next,
    input  logic           [             4:0] rows_total,
    input  logic           [     SLICE_W-1:0] slice_last,
    input  logic                              stop,
    input  logic                              fp8,
    input  logic           [      FP32_W-1:0] k_inv_scale,
    input  logic           [      FP32_W-1:0] v_inv_scale,
           sk_rd_if.client                    new_rd,
    output logic                              fill_enable   [2],
    output logic           [TILE_TOKEN_W-1:0] fill_row,
    output logic           [     SLICE_W-1:0] fill_slice,
    output logic           [      DATA_W-1:0] fill_data,
    output logic                              fill_done,
    output logic                              read_error,
    output logic                              reads_idle
);

  localparam int PageBeats = 4096 / BEAT_BYTES;
  localparam int ReadBeatsWidth = 9;

  logic [        ADDR_W-1:0] read_addr;
  logic [ReadBeatsWidth-1:0] read_left;
  logic [ReadBeatsWidth-1:0] read_out;
  logic [ReadBeatsWidth-1:0] read_total;
  logic [ReadBeatsWidth-1:0] setup_total;
  logic [ReadBeatsWidth-1:0] fill_count;
  logic                      read_take;
  logic                      rsp_take;
  logic [        ADDR_W-1:0] next_addr;
  logic [ReadBeatsWidth-1:0] next_left;

  assign read_take = new_rd.req_valid && new_rd.req_ready;
  assign rsp_take = new_rd.rsp_valid && new_rd.rsp_ready;
  assign next_addr = read_addr + ADDR_W'({new_rd.req_beats, LINE_SHIFT'(0)});
  assign next_left = read_left - ReadBeatsWidth'(new_rd.req_beats);
  assign setup_total = ReadBeatsWidth'({new_rows, 1'b0}) << row_shift_next;

  // Split reads at 64 beats and 4 KiB
  function automatic logic [BEATS_W-1:0] split_beats(logic [11:LINE_SHIFT] line,
                                                     logic [ReadBeatsWidth-1:0] left);
    logic [BEATS_W-1:0] to_boundary;
    to_boundary = BEATS_W'(PageBeats) - BEATS_W'(line);
    return (ReadBeatsWidth'(to_boundary) < left) ? to_boundary : BEATS_W'(left);
  endfunction

  // Offer reads until the rows are requested or the job stops
  // The channel drops a stopped job's reads that have no address yet, and the offered one with
  // them.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      new_rd.req_valid  <= 1'b0;
      new_rd.rsp_ready  <= 1'b0;
      new_rd.req_cancel <= '0;
    end else begin
      new_rd.rsp_ready  <= 1'b1;
      new_rd.req_cancel <= stop ? CONTEXTS'(1) << ctx : '0;
      if (setup) begin
        new_rd.req_valid <= 1'b1;
      end else if (read_take) begin
        new_rd.req_valid <= next_left != '0 && !stop;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (setup) begin
      read_addr <= new_addr;
      read_left <= setup_total;
      read_total <= setup_total;
      new_rd.req_ctx <= ctx;
      new_rd.req_addr <= new_addr;
      new_rd.req_beats <= split_beats(new_addr[11:LINE_SHIFT], setup_total);
    end else if (read_take) begin
      read_addr <= next_addr;
      read_left <= next_left;
      new_rd.req_addr <= next_addr;
      new_rd.req_beats <= split_beats(next_addr[11:LINE_SHIFT], next_left);
    end
  end

  // Count reads in flight, each ending at its last beat or its drop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_out <= '0;
    end else begin
      read_out <= read_out + ReadBeatsWidth'(read_take) -
          ReadBeatsWidth'((rsp_take && new_rd.rsp_last) || new_rd.rsp_drop);
    end
  end

  assign read_error = rsp_take && new_rd.rsp_error;

  // Step through K rows, then V rows
  logic                    fill_plane;
  logic [TILE_TOKEN_W-1:0] read_row;
  logic [     SLICE_W-1:0] read_slice;

  always_ff @(posedge clk) begin
    if (!rst_n || setup) begin
      fill_plane <= 1'b0;
      read_row   <= '0;
      read_slice <= '0;
    end else if (rsp_take) begin
      if (read_slice == slice_last) begin
        read_slice <= '0;
        if (5'(read_row) == rows_total - 1'b1) begin
          read_row   <= '0;
          fill_plane <= 1'b1;
        end else begin
          read_row <= read_row + 1'b1;
        end
      end else begin
        read_slice <= read_slice + 1'b1;
      end
    end
  end

  // Quantize rows of FP8 slots
  // The buffer then holds the BF16 value of each stored code, which is what a later job reads.
  localparam int TagWidth = 1 + TILE_TOKEN_W + SLICE_W;

  logic                    quant_valid;
  logic [      DATA_W-1:0] quant_data;
  logic [    TagWidth-1:0] quant_tag;
  logic                    quant_plane;
  logic [TILE_TOKEN_W-1:0] quant_row;
  logic [     SLICE_W-1:0] quant_slice;
  logic                    quant_busy;
  logic [             1:0] quant_pending;

  sk_append_copy_quant #(
      .TAG_WIDTH(TagWidth)
  ) u_quant (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp_take && fp8),
      .in_data  (new_rd.rsp_data),
      .in_scale (fill_plane ? v_inv_scale : k_inv_scale),
      .in_tag   ({fill_plane, read_row, read_slice}),
      .out_valid(quant_valid),
      .out_data (quant_data),
      .out_tag  (quant_tag)
  );

  assign {quant_plane, quant_row, quant_slice} = quant_tag;

  // Track beats inside the quantizer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quant_pending <= '0;
    end else begin
      quant_pending <= {quant_pending[0], rsp_take && fp8};
    end
  end

  assign quant_busy = quant_pending != '0 || quant_valid;
  assign reads_idle = !new_rd.req_valid && read_out == '0 && !quant_busy;

  // Write the buffer, directly for BF16 slots
  always_comb begin
    if (fp8) begin
      fill_enable[0] = quant_valid && !quant_plane;
      fill_enable[1] = quant_valid && quant_plane;
      fill_row = quant_row;
      fill_slice = quant_slice;
      fill_data = quant_data;
    end else begin
      fill_enable[0] = rsp_take && !fill_plane;
      fill_enable[1] = rsp_take && fill_plane;
      fill_row = read_row;
      fill_slice = read_slice;
      fill_data = new_rd.rsp_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || setup) begin
      fill_count <= '0;
    end else if (fill_enable[0] || fill_enable[1]) begin
      fill_count <= fill_count + 1'b1;
    end
  end

  assign fill_done = fill_count == read_total;

endmodule
