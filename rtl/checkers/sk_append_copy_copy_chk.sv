// Copy and compress command checker

module sk_append_copy_copy_chk
  import sk_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               command_accept,
    input logic               read_idle,
    input logic               write_idle,
    input logic               write_buffered,
    input logic               encode,
    input logic               write_take,
    input logic               write_last,
    input logic [LINES_W-1:0] write_lines,
    input logic [LINES_W-1:0] encoder_out_lines,
    input logic               encoder_start,
    input logic               encoder_out_valid,
    input logic               compress,
    input logic               fallback,
    input logic [LINES_W-1:0] raw_lines,
    input logic               report_load,
    input logic [LINES_W-1:0] stream_k_lines,
    input logic [LINES_W-1:0] stream_v_lines,
    input logic               ev_valid,
    input logic [        1:0] ev_format
);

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

  // Start every command on an empty datapath, also after a failed one
  assert_empty_start :
  assert property (command_accept |-> read_idle && write_idle && !write_buffered &&
                   !encoder_out_valid)
  else $error("copy command accepted while the datapath still holds beats");

  // Count the stream exactly as the encoder does
  assert_stream_lines :
  assert property (encode && write_take && write_last |-> write_lines + 1'b1 == encoder_out_lines)
  else $error("stream length differs from the encoder's line count");

  assert_encoder_idle :
  assert property (encoder_start |-> !encoder_out_valid)
  else $error("plane started while the encoder still holds output");

  assert_fallback_compress :
  assert property (fallback |-> compress)
  else $error("raw fallback outside a compress command");

  // Report a compressed result only when it fits
  assert_result :
  assert property (report_load && encode |-> stream_k_lines <= raw_lines &&
                   stream_v_lines <= raw_lines && stream_k_lines != '0 && stream_v_lines != '0)
  else $error("compressed result longer than the raw plane");

  assert_result_format :
  assert property (ev_valid |-> ev_format == FMT_BF16 || ev_format == FMT_COMP)
  else $error("copy result format is neither BF16 nor compressed");

  // Compress results
  cover_compressed :
  cover property (report_load && compress && !fallback);

  cover_raw_fallback :
  cover property (report_load && fallback);

endmodule
