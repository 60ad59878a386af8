// Finalize output normalization

module sk_finalize_norm
  import sk_pkg::*;
  import sk_arith_pkg::fp32_t;
  import sk_arith_pkg::bf16_t;
  import sk_finalize_pkg::*;
#(
    parameter int LANES = 512,
    parameter int MAX_HEAD_DIM = 256,
    localparam int RowsPar = LANES / 64,
    localparam int GroupWidth = $clog2(MAX_ROWS / RowsPar),
    localparam int AddressBits = $clog2(MAX_ROWS / RowsPar * MAX_HEAD_DIM / 2),
    localparam int FillWidth = $clog2(ROW_BEATS_MAX + 1)
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         job_valid,
    output logic                                         job_ready,
    input  logic            [     CTX_W-1:0]             job_ctx,
    input  logic            [    ROWS_W-1:0]             job_rows,
    input  sk_head_dim_e                                 job_head_dim,
    output logic            [     CTX_W-1:0]             scale_ctx,
    output logic            [GroupWidth-1:0]             scale_group,
    input  logic            [   RowsPar-1:0][FP32_W-1:0] scale_value,
    input  logic            [   RowsPar-1:0]             scale_masked,
    output logic            [     CTX_W-1:0]             lse_ctx,
    output logic            [LSE_BEAT_W-1:0]             lse_beat,
    input  logic            [    DATA_W-1:0]             lse_data,
           sk_orw_if.reader                              o,
    output logic                                         buffer_write,
    output logic            [  BUFFER_W-1:0]             buffer_address,
    output logic            [    DATA_W-1:0]             buffer_data,
    output logic                                         filled_valid,
    output logic            [ FillWidth-1:0]             filled_beats,
    input  logic                                         drained,
    output logic                                         release_valid,
    output logic            [     CTX_W-1:0]             release_ctx
);

  localparam int RowIndexWidth = (RowsPar > 1) ? $clog2(RowsPar) : 1;
  localparam int RowCountWidth = $clog2(RowsPar + 1);
  localparam int SliceWidth = $clog2(ROW_BEATS_MAX);
  localparam int ReadLatency = 2;
  localparam int RoundLatency = 3;
  localparam int PairBits = 2 * BF16_W;

  typedef enum logic [1:0] {
    NORM_IDLE,
    NORM_LSE,
    NORM_READ,
    NORM_FLUSH
  } norm_state_e;

  // Per-read tag, carried beside the O word
  typedef struct packed {
    logic [CTX_W-1:0]         ctx;
    logic [GroupWidth-1:0]    group;
    logic [PAIR_W-1:0]        pair;
    logic [SliceWidth-1:0]    slice;
    logic                     slice_last;
    logic [BUFFER_W-1:0]      base;
    logic [RowCountWidth-1:0] rows;
    logic [SLICE_SHIFT_W-1:0] shift;
    logic                     job_last;
  } read_tag_t;

  // Part of the tag still needed after the multiply
  typedef struct packed {
    logic [PAIR_W-1:0]        pair;
    logic [SliceWidth-1:0]    slice;
    logic                     slice_last;
    logic [BUFFER_W-1:0]      base;
    logic [RowCountWidth-1:0] rows;
    logic [SLICE_SHIFT_W-1:0] shift;
    logic                     job_last;
  } pack_tag_t;

  norm_state_e                      state;
  logic        [         CTX_W-1:0] cur_ctx;
  logic        [ SLICE_SHIFT_W-1:0] cur_shift;
  logic        [    LSE_BEAT_W-1:0] lse_last;
  logic        [    GroupWidth-1:0] group;
  logic        [    GroupWidth-1:0] group_last;
  logic        [        PAIR_W-1:0] pair;
  logic        [    SliceWidth-1:0] slice;
  logic        [   AddressBits-1:0] address;
  logic        [      BUFFER_W-1:0] alloc_pointer;
  logic        [      BUFFER_W-1:0] group_base;
  logic        [BUFFER_COUNT_W-1:0] free;
  logic        [BUFFER_COUNT_W-1:0] allocated;
  logic        [        ROWS_W-1:0] rows_left;
  logic        [        ROWS_W-1:0] rows_after;
  logic        [ RowCountWidth-1:0] group_rows;
  logic        [BUFFER_COUNT_W-1:0] group_beats;
  logic                             group_end;
  logic                             group_start;
  logic                             space_ok;
  logic                             slice_last;
  logic                             pair_last;
  logic                             issue;
  logic                             lse_write;
  logic                             job_written;
  logic                             hold_active;
  read_tag_t                        issue_tag;

  assign job_ready = state == NORM_IDLE;

  assign group_start = pair == '0 && slice == '0;
  assign space_ok = free >= group_beats;
  assign pair_last = pair == PAIR_W'(PAIRS_PER_BEAT - 1);
  assign slice_last = slice == SliceWidth'((1 << cur_shift) - 1);

  // Write LSE beats first, then read O group by group
  assign lse_write = state == NORM_LSE && !hold_active && free != '0;
  assign issue = state == NORM_READ && (!group_start || space_ok);
  assign group_end = issue && pair_last && slice_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= NORM_IDLE;
    end else begin
      case (state)
        NORM_IDLE: begin
          if (job_valid) begin
            state <= NORM_LSE;
          end
        end
        NORM_LSE: begin
          if (lse_write && lse_beat == lse_last) begin
            state <= NORM_READ;
          end
        end
        NORM_READ: begin
          if (group_end && group == group_last) begin
            state <= NORM_FLUSH;
          end
        end
        default: begin
          if (job_written) begin
            state <= NORM_IDLE;
          end
        end
      endcase
    end
  end

  // Size each group of rows one group ahead
  logic [RowCountWidth-1:0] first_rows;
  logic [RowCountWidth-1:0] next_rows;

  assign rows_after = rows_left - ROWS_W'(RowsPar);
  assign first_rows = (job_rows > ROWS_W'(RowsPar)) ? RowCountWidth'(RowsPar) :
      RowCountWidth'(job_rows);
  assign next_rows = (rows_after > ROWS_W'(RowsPar)) ? RowCountWidth'(RowsPar) :
      RowCountWidth'(rows_after);

  always_ff @(posedge clk) begin
    if (state == NORM_IDLE && job_valid) begin
      rows_left   <= job_rows;
      group_rows  <= first_rows;
      group_beats <= BUFFER_COUNT_W'(first_rows) << slice_shift(job_head_dim);
    end else if (group_end) begin
      rows_left   <= rows_after;
      group_rows  <= next_rows;
      group_beats <= BUFFER_COUNT_W'(next_rows) << cur_shift;
    end
  end

  always_ff @(posedge clk) begin
    if (state == NORM_IDLE && job_valid) begin
      cur_ctx <= job_ctx;
      cur_shift <= slice_shift(job_head_dim);
      lse_last <= LSE_BEAT_W'((job_rows - 1'b1) >> $clog2(LSE_PER_BEAT));
      group_last <= GroupWidth'((job_rows - 1'b1) >> $clog2(RowsPar));
    end
  end

  // Step LSE beat, pair, slice and group
  always_ff @(posedge clk) begin
    if (state == NORM_IDLE) begin
      lse_beat <= '0;
      pair <= '0;
      slice <= '0;
      group <= '0;
      address <= '0;
    end else begin
      if (lse_write) begin
        lse_beat <= lse_beat + 1'b1;
      end
      if (issue) begin
        address <= address + 1'b1;
        pair <= pair + 1'b1;
        if (pair_last) begin
          slice <= slice_last ? '0 : slice + 1'b1;
          if (slice_last) begin
            group <= group + 1'b1;
          end
        end
      end
    end
  end

  assign lse_ctx   = cur_ctx;

  // Allocate buffer beats in write order
  assign allocated = lse_write ? BUFFER_COUNT_W'(1) : (issue && group_start) ? group_beats : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free <= BUFFER_COUNT_W'(BUFFER_BEATS);
      alloc_pointer <= '0;
    end else begin
      free <= free - allocated + BUFFER_COUNT_W'(drained);
      alloc_pointer <= alloc_pointer + BUFFER_W'(allocated);
    end
  end

  always_ff @(posedge clk) begin
    if (issue && group_start) begin
      group_base <= alloc_pointer;
    end
  end

  // Issue O reads from registers
  always_comb begin
    issue_tag.ctx = cur_ctx;
    issue_tag.group = group;
    issue_tag.pair = pair;
    issue_tag.slice = slice;
    issue_tag.slice_last = slice_last;
    issue_tag.base = group_start ? alloc_pointer : group_base;
    issue_tag.rows = group_rows;
    issue_tag.shift = cur_shift;
    issue_tag.job_last = pair_last && slice_last && group == group_last;
  end

  read_tag_t read_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o.rd_enable <= 1'b0;
    end else begin
      o.rd_enable <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      o.rd_ctx  <= cur_ctx;
      o.rd_addr <= address;
      read_tag  <= issue_tag;
    end
  end

  // Fetch the row factors while the store reads
  logic      select_valid;
  read_tag_t select_tag;

  sk_delay #(
      .WIDTH ($bits(read_tag_t)),
      .STAGES(ReadLatency - 1)
  ) u_select_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (o.rd_enable),
      .in_data  (read_tag),
      .out_valid(select_valid),
      .out_data (select_tag)
  );

  assign scale_ctx   = select_tag.ctx;
  assign scale_group = select_tag.group;

  logic                                data_valid;
  logic      [  CTX_W-1:0]             data_ctx;
  pack_tag_t                           data_tag;
  logic      [RowsPar-1:0][FP32_W-1:0] data_scale;
  logic      [RowsPar-1:0]             data_masked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_valid <= 1'b0;
    end else begin
      data_valid <= select_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (select_valid) begin
      data_ctx <= select_tag.ctx;
      data_tag.pair <= select_tag.pair;
      data_tag.slice <= select_tag.slice;
      data_tag.slice_last <= select_tag.slice_last;
      data_tag.base <= select_tag.base;
      data_tag.rows <= select_tag.rows;
      data_tag.shift <= select_tag.shift;
      data_tag.job_last <= select_tag.job_last;
      data_scale <= scale_value;
      data_masked <= scale_masked;
    end
  end

  // Release the context once its last O word and factors are taken
  assign release_valid = data_valid && data_tag.job_last;
  assign release_ctx   = data_ctx;

  // Multiply and round every row and dim of the word
  logic  [RowsPar-1:0][1:0] product_valid;
  fp32_t [RowsPar-1:0][1:0] product;
  bf16_t [RowsPar-1:0][1:0] rounded;
  // The tag delay line carries the valid of the whole word
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [RowsPar-1:0][1:0] rounded_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar row = 0; row < RowsPar; row++) begin : g_row
    for (genvar dim = 0; dim < 2; dim++) begin : g_dim
      sk_fp32_mul u_mul (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (data_valid),
          .in_a      (fp32_t'(o.rd_data[(row*2+dim)*FP32_W+:FP32_W])),
          .in_b      (fp32_t'(data_scale[row])),
          .out_valid (product_valid[row][dim]),
          .out_result(product[row][dim])
      );

      sk_bf16_round u_round (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (product_valid[row][dim]),
          .in_a      (product[row][dim]),
          .out_valid (rounded_valid[row][dim]),
          .out_result(rounded[row][dim])
      );
    end
  end

  logic                    pack_valid;
  pack_tag_t               pack_tag;
  logic      [RowsPar-1:0] pack_masked;

  sk_delay #(
      .WIDTH ($bits(pack_tag_t) + RowsPar),
      .STAGES(RoundLatency)
  ) u_pack_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (data_valid),
      .in_data  ({data_tag, data_masked}),
      .out_valid(pack_valid),
      .out_data ({pack_tag, pack_masked})
  );

  // Masked rows write +0 whatever O and l hold
  logic [RowsPar-1:0][PairBits-1:0] pair_value;

  always_comb begin
    for (int row = 0; row < RowsPar; row++) begin
      pair_value[row] = pack_masked[row] ? '0 : {rounded[row][1], rounded[row][0]};
    end
  end

  // Assemble 16 pairs per row, then hold the finished beats for writing
  localparam int AssemblyBits = DATA_W - PairBits;

  logic [      RowsPar-1:0][AssemblyBits-1:0] assembly;
  logic [      RowsPar-1:0][      DATA_W-1:0] hold;
  logic [     BUFFER_W-1:0]                   hold_base;
  logic [   SliceWidth-1:0]                   hold_slice;
  logic                                       hold_slice_last;
  logic [RowCountWidth-1:0]                   hold_rows;
  logic [SLICE_SHIFT_W-1:0]                   hold_shift;
  logic                                       hold_job_last;
  logic [RowIndexWidth-1:0]                   hold_row;
  logic                                       hold_row_last;

  always_ff @(posedge clk) begin
    if (pack_valid) begin
      for (int row = 0; row < RowsPar; row++) begin
        for (int index = 0; index < PAIRS_PER_BEAT - 1; index++) begin
          if (pack_tag.pair == PAIR_W'(index)) begin
            assembly[row][index*PairBits+:PairBits] <= pair_value[row];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pack_valid && pack_tag.pair == PAIR_W'(PAIRS_PER_BEAT - 1)) begin
      for (int row = 0; row < RowsPar; row++) begin
        hold[row] <= {pair_value[row], assembly[row]};
      end
      hold_base <= pack_tag.base;
      hold_slice <= pack_tag.slice;
      hold_slice_last <= pack_tag.slice_last;
      hold_rows <= pack_tag.rows;
      hold_shift <= pack_tag.shift;
      hold_job_last <= pack_tag.job_last;
    end
  end

  assign hold_row_last = RowCountWidth'(hold_row) == hold_rows - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_active <= 1'b0;
      hold_row <= '0;
    end else if (pack_valid && pack_tag.pair == PAIR_W'(PAIRS_PER_BEAT - 1)) begin
      hold_active <= 1'b1;
      hold_row <= '0;
    end else if (hold_active) begin
      hold_active <= !hold_row_last;
      hold_row <= hold_row + 1'b1;
    end
  end

  assign job_written = hold_active && hold_row_last && hold_job_last;

  // Write held beats ahead of LSE beats
  always_comb begin
    buffer_write = hold_active || lse_write;
    if (hold_active) begin
      buffer_address = hold_base + (BUFFER_W'(hold_row) << hold_shift) + BUFFER_W'(hold_slice);
      buffer_data = hold[hold_row];
    end else begin
      buffer_address = alloc_pointer;
      buffer_data = lse_data;
    end
  end

  // Report beats that are complete, in buffer order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filled_valid <= 1'b0;
    end else begin
      filled_valid <= lse_write || (hold_active && hold_slice_last);
    end
  end

  always_ff @(posedge clk) begin
    filled_beats <= hold_active ? FillWidth'(1) << hold_shift : FillWidth'(1);
  end

endmodule
