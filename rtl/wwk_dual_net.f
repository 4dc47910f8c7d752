rtl/wwk_pkg.sv
rtl/wwk_dn_pkg.sv
rtl/wwk_tmr_reg.sv
rtl/wwk_parity_reg.sv
rtl/wwk_apb_slave.sv
rtl/wwk_reg_disagree.sv
rtl/wwk_reg_counters.sv
rtl/wwk_reg_irq.sv
rtl/wwk_sram_sp.sv
rtl/wwk_dn_link_out.sv
rtl/wwk_dn_tx.sv
rtl/wwk_dn_rx.sv
rtl/wwk_dn_filter.sv
rtl/wwk_dn_merge.sv
rtl/wwk_dn_regs.sv
rtl/wwk_dual_net.sv
