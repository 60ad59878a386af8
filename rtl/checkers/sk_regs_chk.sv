// Register bank checker

module sk_regs_chk
  import sk_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic                  apb_pready,
    input logic                  apb_pslverr,
    input logic [APB_DATA_W-1:0] apb_prdata,
    input logic [    QUEUES-1:0] drain_request,
    input logic [    QUEUES-1:0] abort_request,
    input logic [     GEN_W-1:0] slot_gen     [SLOTS],
    input logic [           7:0] irq_status,
    input logic [           7:0] irq_enable,
    input logic                  irq
);

  default clocking @(posedge clk);
  endclocking

  // Judge nothing before the first reset or across one
  logic reset_seen;
  logic past_valid;

  sk_reset_chk #(
      .DEPTH(0)
  ) u_reset_chk (
      .clk       (clk),
      .rst_n     (rst_n),
      .past_valid(reset_seen)
  );

  sk_reset_chk u_past_chk (
      .clk       (clk),
      .rst_n     (rst_n),
      .past_valid(past_valid)
  );

  default disable iff (!rst_n || !reset_seen);

  // Nothing is accepted in the first cycle after reset
  assert_ready_low_in_reset :
  assert property (!$past(rst_n) |-> !apb_pready)
  else $error("PREADY high after a reset cycle");

  // Exactly one wait state
  assert_first_cycle_waits :
  assert property (apb_psel && !apb_penable |=> !apb_pready)
  else $error("PREADY high in the first access cycle");

  assert_second_cycle_ready :
  assert property (apb_psel && apb_penable && !apb_pready |=> apb_pready)
  else $error("access not completed in its second cycle");

  assert_ready_in_access :
  assert property (apb_pready |-> apb_psel && apb_penable)
  else $error("PREADY outside an access phase");

  assert_error_with_ready :
  assert property (apb_pslverr |-> apb_pready)
  else $error("PSLVERR without PREADY");

  assert_error_read_zero :
  assert property (apb_pslverr && !apb_pwrite |-> apb_prdata == '0)
  else $error("read with PSLVERR returned data");

  assert_address_stable :
  assert property (apb_psel && apb_penable && !apb_pready |=> $stable(apb_paddr))
  else $error("master changed PADDR during an access");

  // Requests towards the queue manager are single pulses
  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    assert_drain_pulse :
    assert property (drain_request[q] |=> !drain_request[q])
    else $error("drain request held for two cycles");

    assert_abort_pulse :
    assert property (abort_request[q] |=> !abort_request[q])
    else $error("abort request held for two cycles");
  end

  // Generation moves by one at a commit
  logic [SLOTS-1:0][GEN_W-1:0] generation;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      generation[s] = slot_gen[s];
    end
  end

  // Compare only with a generation sampled out of reset
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    assert_generation_step :
    assert property (disable iff (!rst_n || !$sampled(
        past_valid
    )) generation[s] != $past(
        generation[s]
    ) |-> generation[s] == $past(
        generation[s]
    ) + 1'b1 && $past(
        apb_psel && apb_pwrite
    ))
    else $error("slot generation changed without a commit");
  end

  // Interrupt follows status and enable
  assert_irq_level :
  assert property (irq == |(irq_status & irq_enable))
  else $error("irq does not match IRQ_STATUS and IRQ_ENABLE");

endmodule
