# GLOBAL CONNECTIONS
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# STANDARD CELL GRID
# The top straps run one layer above the pin layer of the blocks, M6 over
# rpk_mont_mul64 and M7 over rpk_mont.
set block_layer $::env(RPK_BLOCK_LAYER)
set top_layer [dict get {M5 M6 M6 M7} $block_layer]

define_pdn_grid -name {top} -voltage_domains {CORE} -pins $top_layer
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_ring -grid {top} -layers {M5 M6} -widths {0.504 0.544} -spacings {0.096} \
  -core_offset {0.504}
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.16} \
  -offset {1.50} -extend_to_core_ring
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {4.32} \
  -offset {1.504} -extend_to_core_ring
if {$top_layer eq "M7"} {
  add_pdn_stripe -grid {top} -layer {M7} -width {0.288} -spacing {0.096} -pitch {4.32} \
    -offset {1.504} -extend_to_core_ring
}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}
if {$top_layer eq "M7"} {
  add_pdn_connect -grid {top} -layers {M6 M7}
}

# MACRO GRIDS
# The blocks connect from their pin layer to the top straps, as in the
# platform's grid for parents of blocks. That grid would do the same for
# fakeram and fakeregfile, whose power pins are on M4, so they take the
# platform's M4 to M5 macro grid.
set blocks {}
set memories {}
foreach macro [find_macros] {
  set master [[$macro getMaster] getName]
  if {[string match fake* $master]} {
    dict set memories $master 1
  } else {
    dict set blocks $master 1
  }
}

set halo_x $::env(MACRO_ROWS_HALO_X)
set halo_y $::env(MACRO_ROWS_HALO_Y)
if {[dict size $blocks] > 0} {
  define_pdn_grid -macro -cells [dict keys $blocks] -halo "$halo_x $halo_y $halo_x $halo_y" \
    -voltage_domains {CORE} -name {block_grid}
  add_pdn_connect -grid {block_grid} -layers "$block_layer $top_layer"
}
if {[dict size $memories] > 0} {
  define_pdn_grid -macro -cells [dict keys $memories] -halo "$halo_x $halo_y $halo_x $halo_y" \
    -voltage_domains {CORE} -name {memory_grid}
  add_pdn_connect -grid {memory_grid} -layers {M4 M5}
}
