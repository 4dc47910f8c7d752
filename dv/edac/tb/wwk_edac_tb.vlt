`verilator_config

// cocotb drives the harness ports
public_flat_rw -module "wwk_edac_tb" -var "*"

// backdoor access to the stored words
public_flat_rw -module "wwk_sram_sp" -var "memory"

// the upset tests flip TMR replicas and parity-protected registers through VPI
public_flat_rw -module "wwk_tmr_reg" -var "*"
public_flat_rw -module "wwk_parity_reg" -var "value_q"
public_flat_rw -module "wwk_parity_reg" -var "parity_q"

// the saturation test preloads the counters through VPI
public_flat_rw -module "wwk_reg_counters" -var "count_q"

// the held-data tests upset the encoded write data, and the Murphi-derived tests watch the scrub handshake
public_flat_rw -module "wwk_edac_issue" -var "input_code_q"
public_flat_rw -module "wwk_edac_issue" -var "held_code_q"
public_flat_rd -module "wwk_edac_issue" -var "scrub_req_i"
public_flat_rd -module "wwk_edac_issue" -var "scrub_gnt_o"

// the testbench takes every decode edge from the push into the response buffer
public_flat_rd -module "wwk_edac" -var "rsp_push"
