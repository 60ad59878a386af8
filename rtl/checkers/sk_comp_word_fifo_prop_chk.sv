// Compressed stream beat FIFO property checker

module sk_comp_word_fifo_prop_chk #(
    parameter  int WIDTH      = 512,
    parameter  int DEPTH      = 8,
    parameter  int VIEW       = 4,
    localparam int CountWidth = $clog2(DEPTH + 1),
    localparam int PopWidth   = $clog2(VIEW + 1)
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             track_select,
    input logic                             in_valid,
    input logic                             in_ready,
    input logic [     WIDTH-1:0]            in_data,
    input logic [      VIEW-1:0][WIDTH-1:0] view,
    input logic [CountWidth-1:0]            count,
    input logic [  PopWidth-1:0]            pop
);

  logic                  push;
  logic                  pick;
  logic                  tracking;
  logic [CountWidth-1:0] ahead;
  logic [CountWidth-1:0] popped;
  logic [     WIDTH-1:0] tracked_data;
  logic [     WIDTH-1:0] tracked_view;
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

  assign push   = in_valid && in_ready;
  assign popped = CountWidth'(pop);

  // Follow one pushed beat until it is popped. The pick is free in a proof and pseudo-random
  // in simulation, where track_select is tied low.
  assign pick   = push && !tracking && (track_select ^ lfsr[0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lfsr <= 8'h6d;
      tracking <= 1'b0;
      ahead <= '0;
    end else begin
      lfsr <= {lfsr[6:0], lfsr[7] ^ lfsr[5] ^ lfsr[4] ^ lfsr[3]};
      if (pick) begin
        tracking <= 1'b1;
        ahead <= count - popped;
      end else if (tracking && popped != '0) begin
        if (ahead < popped) begin
          tracking <= 1'b0;
        end else begin
          ahead <= ahead - popped;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      tracked_data <= in_data;
    end
  end

  // Pick the view slot of the followed beat
  always_comb begin
    tracked_view = view[0];
    for (int index = 0; index < VIEW; index++) begin
      if (ahead == CountWidth'(index)) begin
        tracked_view = view[index];
      end
    end
  end

  // Check occupancy
  assert_word_fifo_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) int'(count) <= DEPTH);

  assert_word_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !push || int'(count) < DEPTH);

  assert_word_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) popped <= count);

  // Check order of the followed beat
  assert_word_fifo_tracked_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !tracking || ahead < count);

  assert_word_fifo_tracked_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(tracking && int'(ahead) < VIEW) || tracked_view == tracked_data);

endmodule
