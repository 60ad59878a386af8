// Performance counters

module sk_regs_counters
  import sk_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  select,
    input  logic                  clear_write,
    input  logic [           5:0] offset,
    output logic                  hit,
    output logic [APB_DATA_W-1:0] read_data,
    input  logic                  enable,
    input  logic [           1:0] read_beat,
    input  logic                  write_beat,
    input  logic                  record_written,
    input  logic                  job_failed,
    input  logic                  record_lost,
    input  logic                  btc_hit,
    input  logic                  btc_miss,
    input  logic                  fence_done,
    input  logic [          31:0] fence_cycles
);

  localparam logic [5:0] OffsetCycles = 6'h00;
  localparam logic [5:0] OffsetRead0Beats = 6'h04;
  localparam logic [5:0] OffsetRead1Beats = 6'h08;
  localparam logic [5:0] OffsetWriteBeats = 6'h0C;
  localparam logic [5:0] OffsetJobsDone = 6'h10;
  localparam logic [5:0] OffsetJobsFailed = 6'h14;
  localparam logic [5:0] OffsetBtcHits = 6'h18;
  localparam logic [5:0] OffsetBtcMisses = 6'h1C;
  localparam logic [5:0] OffsetFenceLast = 6'h20;
  localparam logic [5:0] OffsetFenceMax = 6'h24;
  localparam logic [5:0] OffsetRecordsLost = 6'h28;
  localparam logic [5:0] OffsetClear = 6'h3C;
  localparam int Events = 9;

  logic [Events-1:0]       event_pulse;
  logic [Events-1:0][31:0] event_count;
  logic [      31:0]       fence_last;
  logic [      31:0]       fence_max;
  logic                    clear;

  assign clear = select && clear_write && offset == OffsetClear;

  // Counted events in register order
  assign event_pulse = {
    record_lost,
    btc_miss,
    btc_hit,
    job_failed,
    record_written,
    write_beat,
    read_beat[1],
    read_beat[0],
    enable
  };

  // Event counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_count <= '0;
    end else if (clear) begin
      event_count <= '0;
    end else begin
      for (int index = 0; index < Events; index++) begin
        if (event_pulse[index]) begin
          event_count[index] <= event_count[index] + 1'b1;
        end
      end
    end
  end

  // Fence latency
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fence_last <= '0;
      fence_max  <= '0;
    end else if (clear) begin
      fence_last <= '0;
      fence_max  <= '0;
    end else if (fence_done) begin
      fence_last <= fence_cycles;
      if (fence_cycles > fence_max) begin
        fence_max <= fence_cycles;
      end
    end
  end

  // Read back
  always_comb begin
    hit = 1'b1;
    read_data = '0;
    case (offset)
      OffsetCycles: read_data = event_count[0];
      OffsetRead0Beats: read_data = event_count[1];
      OffsetRead1Beats: read_data = event_count[2];
      OffsetWriteBeats: read_data = event_count[3];
      OffsetJobsDone: read_data = event_count[4];
      OffsetJobsFailed: read_data = event_count[5];
      OffsetBtcHits: read_data = event_count[6];
      OffsetBtcMisses: read_data = event_count[7];
      OffsetFenceLast: read_data = fence_last;
      OffsetFenceMax: read_data = fence_max;
      OffsetRecordsLost: read_data = event_count[8];
      OffsetClear: read_data = '0;
      default: hit = 1'b0;
    endcase
  end

endmodule
