rtl/wwk_pkg.sv
rtl/wwk_config_pkg.sv
rtl/wwk_hsiao_pkg.sv
rtl/wwk_secded_pkg.sv
rtl/wwk_tmr_reg.sv
rtl/wwk_parity_reg.sv
rtl/wwk_find_first.sv
rtl/wwk_sram_sp.sv
rtl/wwk_route_table.sv
rtl/wwk_input_port.sv
rtl/wwk_alloc_list.sv
rtl/wwk_alloc_rotate.sv
rtl/wwk_alloc_grant.sv
rtl/wwk_allocator.sv
rtl/wwk_crossbar.sv
rtl/wwk_output_port.sv
rtl/wwk_apb_slave.sv
rtl/wwk_config_regs.sv
rtl/wwk_config_cmd.sv
rtl/wwk_config_port.sv
rtl/wwk_timecode.sv
rtl/wwk_fault_manager.sv
rtl/wwk_router.sv
