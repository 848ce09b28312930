# Timing repair with a buffer cap of 50% of the instances, against the tool's 20%
#
# Partitions with RAM macros (dl_tile_iq) carry a skew of 200 to 300 ps between
# the macro clock pins and their flops, and their inputs and outputs need hold
# buffers across it, more than the default cap allows. The cap is raised
# rather than the port delays.
rename repair_timing_helper dl_repair_timing_helper
proc repair_timing_helper { args } {
  dl_repair_timing_helper {*}$args -max_buffer_percent 50
}
