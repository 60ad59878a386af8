// Queue control cover points

module sk_top_cover_chk
  import sk_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [QUEUES-1:0] pause,
    input logic [QUEUES-1:0] drain_request,
    input logic [QUEUES-1:0] abort_request,
    input logic [QUEUES-1:0] queued,
    input logic [QUEUES-1:0] running,
    input logic [       1:0] bursts_out
);

  default clocking @(posedge clk);
  endclocking

  // Judge nothing across a reset
  logic past_valid;

  sk_reset_chk u_reset_chk (
      .clk       (clk),
      .rst_n     (rst_n),
      .past_valid(past_valid)
  );

  default disable iff (!rst_n || !$sampled(
      past_valid
  ));

  // Ring control against the state of the ring's jobs
  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    cover_pause_queued :
    cover property (!pause[q] ##1 pause[q] && queued[q]);

    cover_pause_running :
    cover property (!pause[q] ##1 pause[q] && running[q]);

    cover_pause_bursts :
    cover property (!pause[q] ##1 pause[q] && running[q] && |bursts_out);

    cover_drain_queued :
    cover property (drain_request[q] && queued[q]);

    cover_drain_running :
    cover property (drain_request[q] && running[q]);

    cover_drain_bursts :
    cover property (drain_request[q] && running[q] && |bursts_out);

    cover_abort_queued :
    cover property (abort_request[q] && queued[q]);

    cover_abort_running :
    cover property (abort_request[q] && running[q]);

    cover_abort_bursts :
    cover property (abort_request[q] && running[q] && |bursts_out);
  end

endmodule
