# Power grid of a unit whose blocks hold blocks of their own
#
# The platform's grid for a parent of blocks (BLOCKS_grid_strategy.tcl) reaches
# each block's M5 pins from its M6 straps. A block with blocks of its own takes
# that grid itself, so its pins and straps are on M6 and the parent's M6 is cut
# over it. This grid adds M7 straps over the whole core, which reach those M6
# pins, and keeps M6 for the blocks that end in M5.

source $::env(SCRIPTS_DIR)/util.tcl

add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Core grid
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M7}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_ring -grid {top} -layers {M5 M6} -widths {0.504 0.544} -spacings {0.096} \
  -core_offset {0.504}

add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.16} \
  -offset {1.50} -extend_to_core_ring
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {4.32} \
  -offset {1.504} -extend_to_core_ring
add_pdn_stripe -grid {top} -layer {M7} -width {0.288} -spacing {0.096} -pitch {8.64} \
  -offset {3.0} -extend_to_core_ring

add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}
add_pdn_connect -grid {top} -layers {M6 M7}

# Blocks
# A halo around each block keeps the grid off its pin access.
set macro_names {}
foreach macro [find_macros] {
  dict set macro_names [[$macro getMaster] getName] 1
}
set macro_names [dict keys $macro_names]

set halo_x $::env(MACRO_ROWS_HALO_X)
set halo_y $::env(MACRO_ROWS_HALO_Y)
define_pdn_grid -macro -cells $macro_names \
  -halo "$halo_x $halo_y $halo_x $halo_y" \
  -voltage_domains {CORE} -name ElementGrid

add_pdn_connect -grid {ElementGrid} -layers {M5 M6}
add_pdn_connect -grid {ElementGrid} -layers {M6 M7}
