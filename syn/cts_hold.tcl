# Raise the hold buffer limit of timing repair from 20 to 60 percent of the
# instances. Blocks that capture many ports straight into registers need several
# hold buffers per port register, because the clock tree reaches those registers
# later at WC than the 100 ps latency of the port clock.
rename repair_timing_helper repair_timing_helper_stock

proc repair_timing_helper { args } {
  repair_timing_helper_stock {*}$args -max_buffer_percent 60
}
