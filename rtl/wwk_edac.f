rtl/wwk_pkg.sv
rtl/wwk_hsiao_pkg.sv
rtl/wwk_secded_pkg.sv
rtl/wwk_edac_pkg.sv
rtl/wwk_tmr_reg.sv
rtl/wwk_parity_reg.sv
rtl/wwk_apb_slave.sv
rtl/wwk_reg_disagree.sv
rtl/wwk_reg_counters.sv
rtl/wwk_reg_irq.sv
rtl/wwk_sram_sp.sv
rtl/wwk_edac_issue.sv
rtl/wwk_edac_decode.sv
rtl/wwk_edac_scrub.sv
rtl/wwk_edac_rsp.sv
rtl/wwk_edac_regs.sv
rtl/wwk_edac.sv
