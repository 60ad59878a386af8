// Compressed plane decoder checker

module sk_comp_decoder_chk
  import sk_pkg::*;
#(
    parameter int LANES = 32,
    parameter int BEAT_COUNT_WIDTH = 4,
    parameter int POP_WIDTH = 3,
    parameter int STEPS_WIDTH = 10,
    parameter int LEVEL_WIDTH = 7
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        start,
    input logic [     STEPS_WIDTH-1:0] start_steps,
    input logic                        plane_in_ready,
    input logic                        in_valid,
    input logic                        in_ready,
    input logic [          DATA_W-1:0] in_data,
    input logic                        out_valid,
    input logic                        out_ready,
    input logic [          DATA_W-1:0] out_data,
    input logic                        out_last,
    input logic                        error,
    input logic [BEAT_COUNT_WIDTH-1:0] beat_count,
    input logic [       POP_WIDTH-1:0] beat_pop,
    input logic                        route_active,
    input logic                        decode_valid,
    input logic                        decode_last,
    input logic                        pair_fire,
    input logic                        load_fire,
    input logic                        decode_fire,
    input logic                        stage_valid,
    input logic                        stage_ready,
    input logic [           LANES-1:0] lane_pending,
    input logic [     LEVEL_WIDTH-1:0] lane_level     [LANES],
    input logic                        first_escape,
    input logic [                 2:0] first_parameter,
    input logic                        first_halve
);

  localparam logic [LEVEL_WIDTH-1:0] MinLevel = 7'd24;
  localparam logic [LEVEL_WIDTH-1:0] MaxLevel = 7'd85;
  localparam logic [LEVEL_WIDTH-1:0] MaxPendingLevel = 7'd62;

  // Judge nothing across a reset
  logic past_valid;

  sk_reset_chk u_reset_chk (
      .clk       (clk),
      .rst_n     (rst_n),
      .past_valid(past_valid)
  );

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !$sampled(
      past_valid
  ));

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
      .WIDTH(DATA_W + 1)
  ) u_out_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_valid),
      .ready(out_ready),
      .data ({out_data, out_last})
  );

  // Check plane starts
  assert_start_room :
  assert property (start |-> plane_in_ready)
  else $error("plane start with the start queue full");

  assert_start_steps :
  assert property (start |-> start_steps >= STEPS_WIDTH'(32) && start_steps <= STEPS_WIDTH'(512))
  else $error("plane start with steps outside 32 to 512");

  // Check the stage lockstep
  assert_route_follows_decode :
  assert property (route_active |-> decode_valid && !decode_last)
  else $error("routing a step whose previous step is not in decode");

  assert_pair_single :
  assert property (!(pair_fire && load_fire))
  else $error("plane load while routing a plane");

  assert_beats_present :
  assert property (beat_count >= BEAT_COUNT_WIDTH'(beat_pop))
  else $error("popping beats that have not arrived");

  assert_output_room :
  assert property (stage_valid |-> stage_ready)
  else $error("output FIFO overflow");

  assert_error_pulse :
  assert property (error |=> !error)
  else $error("error held for more than a cycle");

  // Check every lane's bit level at each step start
  for (genvar lane = 0; lane < LANES; lane++) begin : g_level
    assert_level_range :
    assert property (decode_fire |-> lane_level[lane] >= MinLevel && lane_level[lane] <= MaxLevel)
    else $error("lane %0d holds %0d bits at a step start", lane, lane_level[lane]);

    assert_pending_level :
    assert property (decode_fire && lane_pending[lane] |-> lane_level[lane] <= MaxPendingLevel)
    else $error("lane %0d takes a word above %0d bits", lane, MaxPendingLevel);
  end

  // Codes seen by lane 0
  cover_escape :
  cover property (decode_fire && first_escape);

  cover_rice_parameter_0 :
  cover property (decode_fire && !first_escape && first_parameter == 3'd0);

  cover_rice_parameter_1 :
  cover property (decode_fire && !first_escape && first_parameter == 3'd1);

  cover_rice_parameter_2 :
  cover property (decode_fire && !first_escape && first_parameter == 3'd2);

  cover_rice_parameter_3 :
  cover property (decode_fire && !first_escape && first_parameter == 3'd3);

  cover_rice_parameter_4 :
  cover property (decode_fire && !first_escape && first_parameter == 3'd4);

  cover_rice_parameter_5 :
  cover property (decode_fire && !first_escape && first_parameter == 3'd5);

  cover_rice_parameter_6 :
  cover property (decode_fire && !first_escape && first_parameter == 3'd6);

  cover_rice_parameter_7 :
  cover property (decode_fire && !first_escape && first_parameter == 3'd7);

  cover_sum_halving :
  cover property (decode_fire && first_halve);

  // Plane command ahead of its words
  cover_start_words_empty :
  cover property (start && beat_count == '0);

endmodule
