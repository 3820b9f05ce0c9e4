add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSSE$}
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# standard cell rails and the M5 and M6 mesh
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M6}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}

# hard blocks bring their grid up to M5 pins, memories have M4 pins
set hard_blocks {}
set memories {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  if {[string match fake* [$master getName]]} {
    lappend memories [$master getName]
  } else {
    lappend hard_blocks [$master getName]
  }
}

if {[llength $hard_blocks] > 0} {
  define_pdn_grid -macro -cells [lsort -unique $hard_blocks] -halo {2.0 2.0 2.0 2.0} \
    -voltage_domains {CORE} -name {hard_block_grid}
  add_pdn_connect -grid {hard_block_grid} -layers {M5 M6}
}

if {[llength $memories] > 0} {
  define_pdn_grid -macro -cells [lsort -unique $memories] -halo {2.0 2.0 2.0 2.0} \
    -voltage_domains {CORE} -name {memory_grid}
  add_pdn_connect -grid {memory_grid} -layers {M4 M5}
}
