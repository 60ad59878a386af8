// Tile fill observer for the mutant proof

module tile_fill_observer (
    input logic       clk,
    input logic       rst_n,
    input logic       tile_open,
    input logic       write_buffer,
    input logic [1:0] complete,
    input logic       check_buffer,
    input logic       slice_ready
);

  logic [1:0] opened;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      opened <= '0;
    end else if (tile_open) begin
      opened[write_buffer] <= 1'b1;
    end
  end

  // Keep the complete flags and the slice readiness of buffers that have held a tile as
  // matched points, because they are the invariant of the proof
  (* keep *) logic [1:0] opened_complete;
  (* keep *) logic opened_ready;
  assign opened_complete = complete & opened;
  assign opened_ready = slice_ready && opened[check_buffer];

endmodule

bind sk_tile_fill tile_fill_observer u_observer (
    .clk         (clk),
    .rst_n       (rst_n),
    .tile_open   (tile_open),
    .write_buffer(write_buffer),
    .complete    (complete),
    .check_buffer(check_buffer),
    .slice_ready (slice_ready)
);
