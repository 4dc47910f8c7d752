`verilator_config

// cocotb drives the harness ports
public_flat_rw -module "wwk_tb" -var "*"

// the upset tests flip TMR replicas and allocator slot masks through VPI
public_flat_rw -module "wwk_tmr_reg" -var "*"
public_flat_rw -module "wwk_allocator" -var "slot_mask_q"
