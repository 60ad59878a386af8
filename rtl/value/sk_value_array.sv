// Value array

module sk_value_array
  import sk_pkg::*;
#(
    parameter int LANES = 512,
    parameter int MAX_HEAD_DIM = 256
) (
    input logic             clk,
    input logic             rst_n,
          sk_ctx_if.user    ctx,
          sk_elem_if.sink   v,
          sk_prow_if.sink   prow,
          sk_orw_if.user    o,
          sk_done_if.source done
);

  localparam int RowsPar = LANES / 64;
  localparam int RowShift = $clog2(RowsPar);
  localparam int MaxSlices = MAX_HEAD_DIM / SLICE_DIMS;
  localparam int SliceWidth = $clog2(MaxSlices);
  localparam int PairWidth = $clog2(SLICE_DIMS / 2);
  localparam int DimPairWidth = $clog2(MAX_HEAD_DIM / 2);
  localparam int GroupWidth = (MAX_ROWS / RowsPar > 1) ? $clog2(MAX_ROWS / RowsPar) : 1;
  localparam int AddressBits = $clog2(MAX_ROWS / RowsPar * MAX_HEAD_DIM / 2);
  localparam int DoneDepth = CONTEXTS;

  if (LANES != 64 && LANES != 128 && LANES != 256 && LANES != 512) begin : g_lanes_check
    $error("sk_value_array LANES must be 64, 128, 256 or 512");
  end
  if (MAX_HEAD_DIM != 64 && MAX_HEAD_DIM != 128 && MAX_HEAD_DIM != 256) begin : g_dim_check
    $error("sk_value_array MAX_HEAD_DIM must be 64, 128 or 256");
  end

  // Buffer the V tiles
  logic                            item_valid;
  logic                            item_pop;
  logic                            item_job_end;
  logic                            item_buffer;
  logic [               CTX_W-1:0] item_ctx;
  logic [                     1:0] complete;
  logic [TOKEN_W-TILE_TOKEN_W-1:0] tile_base        [      2];
  logic [         TILE_TOKENS-1:0] out_of_range     [      2];
  logic                            slice_ready;
  logic                            release_valid;
  logic                            release_buffer;
  logic                            issue_valid;
  logic [              DATA_W-1:0] v_data           [RowsPar];

  // Hold the issue position
  logic                            active;
  logic                            cur_buffer;
  logic [               CTX_W-1:0] cur_ctx;
  logic [          GroupWidth-1:0] groups_m1;
  logic [        DimPairWidth-1:0] pairs_m1;
  logic [          GroupWidth-1:0] group;
  logic [        DimPairWidth-1:0] dim_pair;
  logic [         AddressBits-1:0] address;
  logic                            phase;
  logic                            candidate_buffer;

  assign candidate_buffer = active ? cur_buffer : item_buffer;

  // Track the V tile fill
  // V tiles need no room beyond the buffer, which the Q loader needs for K
  /* verilator lint_off UNUSEDSIGNAL */
  logic tile_open;
  /* verilator lint_on UNUSEDSIGNAL */
  logic write_enable;
  logic write_buffer;

  sk_tile_fill #(
      .MAX_HEAD_DIM(MAX_HEAD_DIM)
  ) u_fill (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx_state     (ctx.ctx),
      .elem_valid    (v.valid),
      .elem_ready    (v.ready),
      .elem_tag      (v.tag),
      .elem_job_end  (v.job_end),
      .open_ready    (1'b1),
      .tile_open     (tile_open),
      .write_enable  (write_enable),
      .write_buffer  (write_buffer),
      .item_valid    (item_valid),
      .item_pop      (item_pop),
      .item_job_end  (item_job_end),
      .item_buffer   (item_buffer),
      .item_ctx      (item_ctx),
      .complete      (complete),
      .tile_base     (tile_base),
      .out_of_range  (out_of_range),
      .release_valid (release_valid),
      .release_buffer(release_buffer),
      .check_buffer  (candidate_buffer),
      .check_slice   (active ? SliceWidth'(dim_pair >> PairWidth) : '0),
      .slice_ready   (slice_ready)
  );

  // Store and transpose the V tiles
  sk_value_vbuf #(
      .MAX_HEAD_DIM(MAX_HEAD_DIM),
      .COPIES      (RowsPar)
  ) u_vbuf (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_enable(write_enable),
      .write_buffer(write_buffer),
      .write_token (v.tag.token),
      .write_slice (v.tag.slice[SliceWidth-1:0]),
      .write_data  (v.data),
      .read_enable (issue_valid),
      .read_buffer (candidate_buffer),
      .read_slice  (SliceWidth'(dim_pair >> PairWidth)),
      .read_pair   (PairWidth'(dim_pair)),
      .read_data   (v_data)
  );

  // Collect P rows
  logic                                  shadow_full;
  logic                                  shadow_job_end;
  logic [                     CTX_W-1:0] shadow_ctx;
  logic [                GroupWidth-1:0] shadow_group;
  logic [             RowsPar*ROW_W-1:0] shadow_query_token;
  logic [       RowsPar*TILE_TOKENS-1:0] active_masked;
  logic                                  shadow_take;
  logic [RowsPar*TILE_TOKENS*FP32_W-1:0] active_p;
  logic [            RowsPar*FP32_W-1:0] active_alpha;
  logic [                   RowsPar-1:0] active_o_zero;

  sk_value_pbuf #(
      .ROWS_PAR(RowsPar)
  ) u_pbuf (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctx_state         (ctx.ctx),
      .prow_valid        (prow.valid),
      .prow_ready        (prow.ready),
      .prow_ctx          (prow.ctx),
      .prow_row          (prow.row),
      .prow_p            (prow.p),
      .prow_alpha        (prow.alpha),
      .prow_o_zero       (prow.o_zero),
      .prow_job_end      (prow.job_end),
      .shadow_full       (shadow_full),
      .shadow_job_end    (shadow_job_end),
      .shadow_ctx        (shadow_ctx),
      .shadow_group      (shadow_group),
      .shadow_query_token(shadow_query_token),
      .shadow_take       (shadow_take),
      .active_p          (active_p),
      .active_alpha      (active_alpha),
      .active_o_zero     (active_o_zero)
  );

  // Check group readiness
  logic tile_start;
  logic end_issue;
  logic group_ready;
  logic slice_start;
  logic group_start;
  logic phase_ok;
  logic last_pair;
  logic last_group;
  logic drop_rows;
  logic drop_tile;

  always_comb begin
    group_ready = shadow_full && !shadow_job_end;
    phase_ok = phase == (active ? dim_pair[0] : 1'b0);
    last_pair = dim_pair == pairs_m1;
    last_group = group == groups_m1;
  end

  // Issue one dim pair per cycle
  // Address bit 0 of every issue equals the cycle phase, so each O read and the
  // write seven cycles later fall in different banks. A stall of an odd number
  // of cycles costs one more cycle to realign.
  always_comb begin
    tile_start = !active && item_valid && !item_job_end && group_ready && slice_ready && phase_ok;
    end_issue = !active && item_valid && item_job_end && shadow_full && shadow_job_end;
    group_start = tile_start || (active && dim_pair == '0 && group_ready && slice_ready && phase_ok);
    slice_start = active && dim_pair != '0 && PairWidth'(dim_pair) == '0 && slice_ready && phase_ok;
    issue_valid = group_start || slice_start || (active && PairWidth'(dim_pair) != '0 && phase_ok);
    item_pop = tile_start || end_issue || drop_tile;
    shadow_take = group_start || end_issue || drop_rows;
    release_valid = (active && issue_valid && last_pair && last_group) || drop_tile;
    release_buffer = drop_tile ? item_buffer : cur_buffer;
  end

  // Drop unmatched work of a killed job
  // The two decoders of a killed job may stop at different tiles. At the job
  // end, P rows without a V tile and a V tile without P rows are discarded.
  always_comb begin
    drop_rows = !active && item_valid && item_job_end && shadow_full && !shadow_job_end;
    drop_tile = !active && item_valid && !item_job_end && complete[item_buffer] && shadow_full &&
        shadow_job_end;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= 1'b0;
      active <= 1'b0;
      group <= '0;
      dim_pair <= '0;
      address <= '0;
    end else begin
      phase <= !phase;
      if (tile_start) begin
        active <= 1'b1;
        group <= '0;
        dim_pair <= DimPairWidth'(1);
        address <= AddressBits'(1);
      end else if (issue_valid) begin
        address <= address + 1'b1;
        if (!last_pair) begin
          dim_pair <= dim_pair + 1'b1;
        end else begin
          dim_pair <= '0;
          if (!last_group) begin
            group <= group + 1'b1;
          end else begin
            group  <= '0;
            active <= 1'b0;
          end
        end
      end
    end
  end

  // Latch tile parameters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_buffer <= 1'b0;
      cur_ctx <= '0;
      groups_m1 <= '0;
      pairs_m1 <= '0;
    end else if (tile_start) begin
      cur_buffer <= item_buffer;
      cur_ctx <= item_ctx;
      groups_m1 <= GroupWidth'((ctx.ctx[item_ctx].job.rows + ROWS_W'(RowsPar - 1)) >> RowShift) -
          1'b1;
      pairs_m1 <= DimPairWidth'(head_dim_elems(ctx.ctx[item_ctx].job.head_dim) / 2 - 1);
    end
  end

  // Compute the group's token masks
  sk_value_mask #(
      .ROWS_PAR(RowsPar)
  ) u_mask (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctx_state   (ctx.ctx),
      .start       (group_start),
      .start_ctx   (active ? cur_ctx : item_ctx),
      .tile_base   (tile_base[candidate_buffer]),
      .out_of_range(out_of_range[candidate_buffer]),
      .query_token (shadow_query_token),
      .masked      (active_masked)
  );

  // Multiply, sum and update O
  logic             end_valid;
  logic [CTX_W-1:0] end_ctx;

  sk_value_mac #(
      .ROWS_PAR    (RowsPar),
      .ADDRESS_BITS(AddressBits)
  ) u_mac (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue_valid  (issue_valid || end_issue),
      .issue_first  (group_start),
      .issue_end    (end_issue),
      .issue_ctx    (active ? cur_ctx : item_ctx),
      .issue_address(active ? address : '0),
      .v_data       (v_data),
      .active_p     (active_p),
      .active_alpha (active_alpha),
      .active_o_zero(active_o_zero),
      .active_masked(active_masked),
      .o_rd_enable  (o.rd_enable),
      .o_rd_ctx     (o.rd_ctx),
      .o_rd_addr    (o.rd_addr),
      .o_rd_data    (o.rd_data),
      .o_wr_enable  (o.wr_enable),
      .o_wr_ctx     (o.wr_ctx),
      .o_wr_addr    (o.wr_addr),
      .o_wr_data    (o.wr_data),
      .end_valid    (end_valid),
      .end_ctx      (end_ctx)
  );

  // Signal done after the last O write
  // At most one job end per context is in flight, so the queue never fills.
  /* verilator lint_off UNUSEDSIGNAL */
  logic done_in_ready;
  logic [$clog2(DoneDepth + 1)-1:0] done_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sk_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(DoneDepth)
  ) u_done_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (end_valid),
      .in_ready (done_in_ready),
      .in_data  (end_ctx),
      .out_valid(done.valid),
      .out_ready(done.ready),
      .out_data (done.ctx),
      .count    (done_count)
  );

endmodule
