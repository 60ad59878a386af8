// Codec test harness

module sk_codec_tb
  import sk_pkg::*;
#(
    localparam int StepsWidth = 10
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  dec_start,
    input  logic [StepsWidth-1:0] dec_start_steps,
    input  logic [   LINES_W-1:0] dec_start_lines,
    input  logic                  dec_in_valid,
    output logic                  dec_in_ready,
    input  logic [    DATA_W-1:0] dec_in_data,
    output logic                  dec_out_valid,
    input  logic                  dec_out_ready,
    output logic [    DATA_W-1:0] dec_out_data,
    output logic                  dec_out_last,
    output logic                  dec_error,
    input  logic                  enc_start,
    input  logic [StepsWidth-1:0] enc_start_steps,
    input  logic                  enc_in_valid,
    output logic                  enc_in_ready,
    input  logic [    DATA_W-1:0] enc_in_data,
    output logic                  enc_out_valid,
    input  logic                  enc_out_ready,
    output logic [    DATA_W-1:0] enc_out_data,
    output logic                  enc_out_last,
    output logic [   LINES_W-1:0] enc_out_lines
);

  sk_comp_decoder u_decoder (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (dec_start),
      .start_steps(dec_start_steps),
      .start_lines(dec_start_lines),
      .in_valid   (dec_in_valid),
      .in_ready   (dec_in_ready),
      .in_data    (dec_in_data),
      .out_valid  (dec_out_valid),
      .out_ready  (dec_out_ready),
      .out_data   (dec_out_data),
      .out_last   (dec_out_last),
      .error      (dec_error)
  );

  sk_compress_encoder u_encoder (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (enc_start),
      .start_steps(enc_start_steps),
      .in_valid   (enc_in_valid),
      .in_ready   (enc_in_ready),
      .in_data    (enc_in_data),
      .out_valid  (enc_out_valid),
      .out_ready  (enc_out_ready),
      .out_data   (enc_out_data),
      .out_last   (enc_out_last),
      .out_lines  (enc_out_lines)
  );

endmodule
