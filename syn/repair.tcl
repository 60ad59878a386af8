# Timing repair limits

# Let timing repair insert buffers up to the instance count
# The port budgets refer to the ideal clock edge, and the flops see the clock
# tree's insertion delay of 150 to 250 ps at the fast corner, so an input that
# reaches a flop through a few cells needs about that much hold delay. On
# sk_bt_walker this took more buffers than the stock limit of a fifth of the
# instances, and the clock tree step stopped with RSZ-0060.
if { [info commands sk_stock_repair_timing_helper] eq "" } {
  rename repair_timing_helper sk_stock_repair_timing_helper
  proc repair_timing_helper { args } {
    sk_stock_repair_timing_helper {*}$args -max_buffer_percent 100
  }
}
