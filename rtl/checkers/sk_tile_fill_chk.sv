// Tile fill checker

module sk_tile_fill_chk #(
    parameter int COUNT_WIDTH = 8
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   elem_valid,
    input logic                   elem_ready,
    input logic                   elem_job_end,
    input logic                   tile_open,
    input logic                   tile_done,
    input logic                   in_tile,
    input logic                   write_enable,
    input logic                   write_buffer,
    input logic [            1:0] busy,
    input logic [            1:0] complete,
    input logic [COUNT_WIDTH-1:0] written_0,
    input logic [COUNT_WIDTH-1:0] written_1,
    input logic [COUNT_WIDTH-1:0] tile_last_beat,
    input logic                   release_valid,
    input logic                   release_buffer
);

  logic [COUNT_WIDTH-1:0] written_here;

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

  assign written_here = write_buffer ? written_1 : written_0;

  // Open only a free buffer
  assert_open_free :
  assert property (tile_open |-> !busy[write_buffer])
  else $error("tile opened in a buffer that is still in use");

  assert_write_owned :
  assert property (write_enable && !tile_open |-> in_tile && busy[write_buffer])
  else $error("beat written outside an open tile");

  // A tile never takes more beats than its size
  assert_fill_bound :
  assert property (in_tile |-> written_here <= tile_last_beat + 1'b1)
  else $error("tile written past its last beat");

  assert_open_incomplete :
  assert property (in_tile |-> !complete[write_buffer])
  else $error("tile still filling is marked complete");

  // A closed tile moves the writer to the other buffer
  assert_done_flips :
  assert property (tile_done |=> !in_tile && write_buffer != $past(write_buffer))
  else $error("closed tile did not switch buffers");

  // Release only what is held
  assert_release_busy :
  assert property (release_valid |-> busy[release_buffer])
  else $error("release of a free buffer");

  // A job end is taken only between tiles
  assert_end_between_tiles :
  assert property (elem_valid && elem_ready && elem_job_end |-> !in_tile)
  else $error("job end taken inside a tile");

endmodule
