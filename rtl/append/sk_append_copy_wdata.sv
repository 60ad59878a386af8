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
  logic                              inflight;
  logic                              inflight_last;
  logic                              inflight_plane;
  logic   [ $clog2(DataDepth+1)-1:0] data_count;
  // The writer bounds open bursts below the depth and reads wait for data FIFO credit
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              burst_in_ready;
  logic   [$clog2(BurstDepth+1)-1:0] burst_count;
  logic                              data_in_ready;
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

  // Read one slice per cycle while the data FIFO has room
  assign burst_pop = burst_valid && !active;
  assign request = active && (32'(data_count) + 32'(inflight)) < DataDepth;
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
      end else if (grant && left == BEATS_W'(1)) begin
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
      left <= left - 1'b1;
      if (copy_slice == slice_last) begin
        copy_slice <= '0;
        copy_row   <= copy_row + 1'b1;
      end else begin
        copy_slice <= copy_slice + 1'b1;
      end
    end
    if (grant) begin
      inflight_last  <= left == BEATS_W'(1);
      inflight_plane <= plane;
    end
  end

  // Queue write beats
  sk_fifo #(
      .WIDTH(DATA_W + 1),
      .DEPTH(DataDepth)
  ) u_data (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (inflight),
      .in_ready (data_in_ready),
      .in_data  ({copy_data[inflight_plane], inflight_last}),
      .out_valid(w_valid),
      .out_ready(w_ready),
      .out_data ({w_data, w_last}),
      .count    (data_count)
  );

  assign idle = !active && !burst_valid && !inflight && data_count == '0;

endmodule
