`verilator_config

// cocotb drives the harness ports
public_flat_rw -module "wwk_edac_tb" -var "*"

// backdoor access to the stored words
public_flat_rw -module "wwk_sram_sp" -var "memory"

// the upset tests flip TMR replicas and parity-protected registers through VPI
public_flat_rw -module "wwk_tmr_reg" -var "*"
public_flat_rw -module "wwk_parity_reg" -var "value_q"
public_flat_rw -module "wwk_parity_reg" -var "parity_q"
