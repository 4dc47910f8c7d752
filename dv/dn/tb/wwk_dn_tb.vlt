`verilator_config

// cocotb drives the harness ports
public_flat_rw -module "wwk_dn_tb" -var "*"

// the upset tests flip TMR replicas and parity-protected registers through VPI
public_flat_rw -module "wwk_tmr_reg" -var "*"
public_flat_rw -module "wwk_parity_reg" -var "value_q"
public_flat_rw -module "wwk_parity_reg" -var "parity_q"

// the filter-entry test finds an entry by its tag and flips its parity bit
public_flat_rw -module "wwk_dn_filter" -var "parity_q"
public_flat_rw -module "wwk_dn_filter" -var "source_q"
public_flat_rw -module "wwk_dn_filter" -var "sequence_q"

// the saturation test preloads the counters through VPI
public_flat_rw -module "wwk_reg_counters" -var "count_q"

// the upset tests stand the twin filter's checker down at their first flip
public_flat_rw -module "wwk_dn_filter_check" -var "stand_down"
