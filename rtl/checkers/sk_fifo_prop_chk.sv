// FIFO property checker

module sk_fifo_prop_chk #(
    parameter  int WIDTH      = 8,
    parameter  int DEPTH      = 2,
    localparam int CountWidth = $clog2(DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  track_select,
    input logic                  in_valid,
    input logic                  in_ready,
    input logic [     WIDTH-1:0] in_data,
    input logic                  out_valid,
    input logic                  out_ready,
    input logic [     WIDTH-1:0] out_data,
    input logic [CountWidth-1:0] count
);

  logic                  push;
  logic                  pop;
  logic                  pick;
  logic                  tracking;
  logic [CountWidth-1:0] ahead;
  logic [     WIDTH-1:0] tracked_data;
  logic [           7:0] lfsr;

  // Stay quiet until the first reset, because a clock rising from X at time 0 is an edge.
  // The flag starts from its declaration since nothing can clear it before that reset.
  /* verilator lint_off PROCASSINIT */
  logic                  reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Follow one pushed entry to the head. The pick is free in a proof and pseudo-random in
  // simulation, where track_select is tied low.
  assign pick = push && !tracking && (track_select ^ lfsr[0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lfsr <= 8'hb5;
      tracking <= 1'b0;
      ahead <= '0;
    end else begin
      lfsr <= {lfsr[6:0], lfsr[7] ^ lfsr[5] ^ lfsr[4] ^ lfsr[3]};
      if (pick) begin
        tracking <= 1'b1;
        ahead <= count - CountWidth'(pop);
      end else if (tracking && pop) begin
        if (ahead == '0) begin
          tracking <= 1'b0;
        end else begin
          ahead <= ahead - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      tracked_data <= in_data;
    end
  end

  // Check occupancy
  assert_fifo_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) int'(count) <= DEPTH);

  assert_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !push || pop || int'(count) < DEPTH);

  assert_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !out_valid || count != '0);

  // Check order of the followed entry
  assert_fifo_tracked_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !tracking || ahead < count);

  assert_fifo_tracked_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(tracking && ahead == '0 && out_valid) || out_data == tracked_data);

endmodule
