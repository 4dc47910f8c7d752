`verilator_config

// the table ECC tests flip bits of stored words through VPI
public_flat_rw -module "wwk_sram_sp" -var "memory"
