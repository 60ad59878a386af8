// Compress encoder checker

module sk_compress_encoder_chk
  import sk_pkg::*;
#(
    parameter int LANES = 32,
    parameter int STEPS_WIDTH = 10,
    parameter int LEVEL_WIDTH = 7,
    parameter int PLANE_COUNT_WIDTH = 3
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         start,
    input logic [      STEPS_WIDTH-1:0] start_steps,
    input logic                         front_in_ready,
    input logic                         emit_in_ready,
    input logic [PLANE_COUNT_WIDTH-1:0] front_plane_count,
    input logic [PLANE_COUNT_WIDTH-1:0] emit_plane_count,
    input logic                         in_valid,
    input logic                         in_ready,
    input logic [           DATA_W-1:0] in_data,
    input logic                         out_valid,
    input logic                         out_ready,
    input logic [           DATA_W-1:0] out_data,
    input logic                         out_last,
    input logic [          LINES_W-1:0] out_lines,
    input logic                         accept,
    input logic                         front_plane_valid,
    input logic                         length_push,
    input logic                         length_in_ready,
    input logic                         length_pop,
    input logic                         length_valid,
    input logic                         emit_pop,
    input logic [            LANES-1:0] exhausted,
    input logic [            LANES-1:0] lane_pop,
    input logic [            LANES-1:0] head_valid,
    input logic [            LANES-1:0] head_last,
    input logic [      LEVEL_WIDTH-1:0] level            [LANES]
);

  localparam logic [LEVEL_WIDTH-1:0] MinLevel = 7'd24;
  localparam logic [LEVEL_WIDTH-1:0] MaxLevel = 7'd94;

  // Stay quiet until the first reset, because a clock rising from X at time 0 is an edge.
  // The flag starts from its declaration since nothing can clear it before that reset.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  // Check handshakes
  sk_handshake_chk #(
      .WIDTH(DATA_W)
  ) u_in_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(in_valid),
      .ready(in_ready),
      .data (in_data)
  );

  sk_handshake_chk #(
      .WIDTH(DATA_W + 1 + LINES_W)
  ) u_out_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_valid),
      .ready(out_ready),
      .data ({out_data, out_last, out_lines})
  );

  // Check plane starts
  assert_start_room :
  assert property (start |-> front_in_ready && emit_in_ready)
  else $error("plane start with a start queue full");

  assert_start_steps :
  assert property (start |-> start_steps >= STEPS_WIDTH'(32) && start_steps <= STEPS_WIDTH'(512))
  else $error("plane start with steps outside 32 to 512");

  assert_plane_order :
  assert property (emit_plane_count >= front_plane_count)
  else $error("scheduler ahead of the lanes' planes");

  assert_accept_plane :
  assert property (accept |-> front_plane_valid)
  else $error("input step accepted with no plane open");

  // Check the length queue
  assert_length_room :
  assert property (length_push |-> length_in_ready)
  else $error("length FIFO overflow");

  assert_length_present :
  assert property (length_pop |-> length_valid)
  else $error("length FIFO underflow");

  // Every lane gives up its last word by the plane's last step
  assert_lanes_drained :
  assert property (emit_pop |-> &(exhausted | (lane_pop & head_valid & head_last)))
  else $error("plane ended with lane words left");

  // Check the decoder levels the scheduler follows
  for (genvar lane = 0; lane < LANES; lane++) begin : g_level
    assert_level_range :
    assert property (level[lane] >= MinLevel && level[lane] <= MaxLevel)
    else $error("lane %0d level %0d out of range", lane, level[lane]);

    assert_exhausted_idle :
    assert property (exhausted[lane] |-> !lane_pop[lane])
    else $error("lane %0d popped past its last word", lane);
  end

endmodule
