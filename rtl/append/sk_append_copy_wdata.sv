// Append write data from the forward buffer

module sk_append_copy_wdata
  import sk_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    burst_push,
    input  logic                    burst_plane,
    input  logic [TILE_TOKEN_W-1:0] burst_row,
    input  logic [     SLICE_W-1:0] burst_slice,
    input  logic [     BEATS_W-1:0] burst_beats,
    input  logic [     SLICE_W-1:0] slice_last,
    input  logic                    fp8,
    output logic                    copy_request[2],
    output logic [TILE_TOKEN_W-1:0] copy_row,
    output logic [     SLICE_W-1:0] copy_slice,
    input  logic                    copy_grant  [2],
    input  logic [      DATA_W-1:0] copy_data   [2],
    output logic                    w_valid,
    input  logic                    w_ready,
    output logic [      DATA_W-1:0] w_data,
    output logic                    w_last,
    output logic                    idle
);

  localparam int BurstDepth = 4;
  localparam int DataDepth = 4;
  localparam int DataCountWidth = $clog2(DataDepth + 1);

  // Code of a BF16 value that an E4M3 code holds exactly, from its top 12 bits
  // Buffered FP8 rows hold only such values, so no rounding is needed. NaN reads back as 0x7F.
  localparam int CodeSourceBits = 12;

  function automatic logic [FP8_W-1:0] stored_code(logic [CodeSourceBits-1:0] value);
    logic       sign;
    logic [7:0] exponent;
    logic [2:0] fraction;
    {sign, exponent, fraction} = value;
    if (exponent == 8'hFF) begin
      return 8'h7F;
    end else if (exponent >= 8'd121) begin
      return {sign, 4'(exponent - 8'd120), fraction};
    end else if (exponent == 8'd120) begin
      return {sign, 4'd0, 1'b1, fraction[2:1]};
    end else if (exponent == 8'd119) begin
      return {sign, 4'd0, 2'b01, fraction[2]};
    end else if (exponent == 8'd118) begin
      return {sign, 7'd1};
    end
    return {sign, 7'd0};
  endfunction

  typedef struct packed {
    logic                    plane;
    logic [TILE_TOKEN_W-1:0] row;
    logic [SLICE_W-1:0]      slice;
    logic [BEATS_W-1:0]      beats;
  } burst_t;

  burst_t                            burst;
  logic                              burst_valid;
  logic                              burst_pop;
  logic                              active;
  logic                              plane;
  logic   [             BEATS_W-1:0] left;
  logic                              request;
  logic                              grant;
  logic                              beat_end;
  logic                              inflight;
  logic                              inflight_end;
  logic                              inflight_last;
  logic                              inflight_plane;
  logic   [      DataCountWidth-1:0] reserved;
  logic                              half_valid;
  logic   [            DATA_W/2-1:0] half_codes;
  logic   [            DATA_W/2-1:0] slice_codes;
  logic   [              DATA_W-1:0] read_data;
  logic                              push;
  logic   [              DATA_W-1:0] push_data;
  logic                              pop;
  // The writer bounds open bursts below the depth and reads wait for a reserved beat
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              burst_in_ready;
  logic   [$clog2(BurstDepth+1)-1:0] burst_count;
  logic                              data_in_ready;
  logic   [      DataCountWidth-1:0] data_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Queue accepted bursts
  sk_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(BurstDepth)
  ) u_bursts (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (burst_push),
      .in_ready (burst_in_ready),
      .in_data  ({burst_plane, burst_row, burst_slice, burst_beats}),
      .out_valid(burst_valid),
      .out_ready(burst_pop),
      .out_data (burst),
      .count    (burst_count)
  );

  // Read one slice per cycle while a beat is reserved
  // An FP8 beat holds two slices, so only its first slice reserves a place.
  assign burst_pop = burst_valid && !active;
  assign beat_end = !fp8 || copy_slice[0];
  assign request = active && (reserved < DataCountWidth'(DataDepth) || (fp8 && copy_slice[0]));
  assign grant = plane ? copy_grant[1] : copy_grant[0];
  assign copy_request[0] = request && !plane;
  assign copy_request[1] = request && plane;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active   <= 1'b0;
      inflight <= 1'b0;
    end else begin
      inflight <= grant;
      if (burst_pop) begin
        active <= 1'b1;
      end else if (grant && beat_end && left == BEATS_W'(1)) begin
        active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (burst_pop) begin
      plane <= burst.plane;
      copy_row <= burst.row;
      copy_slice <= burst.slice;
      left <= burst.beats;
    end else if (grant) begin
      if (beat_end) begin
        left <= left - 1'b1;
      end
      if (copy_slice == slice_last) begin
        copy_slice <= '0;
        copy_row   <= copy_row + 1'b1;
      end else begin
        copy_slice <= copy_slice + 1'b1;
      end
    end
    if (grant) begin
      inflight_end   <= beat_end;
      inflight_last  <= beat_end && left == BEATS_W'(1);
      inflight_plane <= plane;
    end
  end

  // Count reserved beats until they leave
  assign pop = w_valid && w_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
    end else begin
      reserved <= reserved + DataCountWidth'(grant && (!fp8 || !copy_slice[0])) -
          DataCountWidth'(pop);
    end
  end

  // Pack FP8 codes, two slices per beat
  assign read_data = copy_data[inflight_plane];

  for (genvar e = 0; e < SLICE_DIMS; e++) begin : g_code
    assign slice_codes[e*FP8_W+:FP8_W] = stored_code(
        read_data[e*BF16_W+BF16_W-CodeSourceBits+:CodeSourceBits]
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_valid <= 1'b0;
    end else if (inflight) begin
      half_valid <= fp8 && !inflight_end;
    end
  end

  always_ff @(posedge clk) begin
    if (inflight && !inflight_end) begin
      half_codes <= slice_codes;
    end
  end

  assign push = inflight && inflight_end;
  assign push_data = fp8 ? {slice_codes, half_codes} : read_data;

  // Queue write beats
  sk_fifo #(
      .WIDTH(DATA_W + 1),
      .DEPTH(DataDepth)
  ) u_data (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (data_in_ready),
      .in_data  ({push_data, inflight_last}),
      .out_valid(w_valid),
      .out_ready(w_ready),
      .out_data ({w_data, w_last}),
      .count    (data_count)
  );

  assign idle = !active && !burst_valid && !inflight && !half_valid && reserved == '0;

endmodule
