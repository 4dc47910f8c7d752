`verilator_config

// cocotb drives the harness ports
public_flat_rw -module "wwk_tb" -var "*"

// the upset tests flip TMR replicas, parity-protected registers, the staged table write and
// allocator slot masks through VPI
public_flat_rw -module "wwk_tmr_reg" -var "*"
public_flat_rw -module "wwk_parity_reg" -var "value_q"
public_flat_rw -module "wwk_parity_reg" -var "parity_q"
public_flat_rw -module "wwk_config_regs" -var "*_q"
public_flat_rw -module "wwk_allocator" -var "slot_mask_q"
