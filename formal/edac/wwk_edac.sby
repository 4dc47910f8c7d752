[tasks]
code
data1
data2
order1
order2
wb1
wb2
bug
bugdata

[options]
code: mode prove
data1: mode bmc
data2: mode bmc
data1: depth 10
data2: depth 9
order1: mode prove
order2: mode prove
wb1: mode prove
wb2: mode prove
bug: mode bmc
bugdata: mode bmc
bug: depth 16
bugdata: depth 10

[engines]
code: abc pdr
data1: smtbmc yices
data2: smtbmc yices
order1: abc pdr
order2: abc pdr
wb1: abc pdr
wb2: abc pdr
bug: smtbmc yices
bugdata: smtbmc yices

[script]
code: read_slang -D FORMAL -D SYNTHESIS --top wwk_edac_code_formal wwk_pkg.sv wwk_hsiao_pkg.sv wwk_secded_pkg.sv wwk_edac_code_formal.sv
data1: read_slang -D FORMAL -D SYNTHESIS -D EDAC_NARROW=4 -G Tmr=0 -G Banks=1 -G BankWords=2 -G ScrubStarve=2 --top wwk_edac_formal wwk_pkg.sv wwk_hsiao_pkg.sv wwk_secded_pkg.sv wwk_edac_pkg.sv wwk_tmr_reg.sv wwk_parity_reg.sv wwk_apb_slave.sv wwk_reg_disagree.sv wwk_reg_counters.sv wwk_reg_irq.sv wwk_edac_issue.sv wwk_edac_decode.sv wwk_edac_scrub.sv wwk_edac_rsp.sv wwk_edac_regs.sv wwk_edac.sv wwk_edac_ram.sv wwk_edac_check.sv wwk_edac_formal.sv
data2: read_slang -D FORMAL -D SYNTHESIS -D EDAC_NARROW=4 -G Tmr=0 -G Banks=2 -G BankWords=2 -G ScrubStarve=2 --top wwk_edac_formal wwk_pkg.sv wwk_hsiao_pkg.sv wwk_secded_pkg.sv wwk_edac_pkg.sv wwk_tmr_reg.sv wwk_parity_reg.sv wwk_apb_slave.sv wwk_reg_disagree.sv wwk_reg_counters.sv wwk_reg_irq.sv wwk_edac_issue.sv wwk_edac_decode.sv wwk_edac_scrub.sv wwk_edac_rsp.sv wwk_edac_regs.sv wwk_edac.sv wwk_edac_ram.sv wwk_edac_check.sv wwk_edac_formal.sv
order1: read_slang -D FORMAL -D SYNTHESIS -D EDAC_FREE_RAM -G Tmr=0 -G Banks=1 -G BankWords=2 -G ScrubStarve=2 --top wwk_edac_formal wwk_pkg.sv wwk_hsiao_pkg.sv wwk_secded_pkg.sv wwk_edac_pkg.sv wwk_tmr_reg.sv wwk_parity_reg.sv wwk_apb_slave.sv wwk_reg_disagree.sv wwk_reg_counters.sv wwk_reg_irq.sv wwk_edac_issue.sv wwk_edac_decode.sv wwk_edac_scrub.sv wwk_edac_rsp.sv wwk_edac_regs.sv wwk_edac.sv wwk_edac_ram.sv wwk_edac_check.sv wwk_edac_formal.sv
order2: read_slang -D FORMAL -D SYNTHESIS -D EDAC_FREE_RAM -G Tmr=0 -G Banks=2 -G BankWords=2 -G ScrubStarve=3 --top wwk_edac_formal wwk_pkg.sv wwk_hsiao_pkg.sv wwk_secded_pkg.sv wwk_edac_pkg.sv wwk_tmr_reg.sv wwk_parity_reg.sv wwk_apb_slave.sv wwk_reg_disagree.sv wwk_reg_counters.sv wwk_reg_irq.sv wwk_edac_issue.sv wwk_edac_decode.sv wwk_edac_scrub.sv wwk_edac_rsp.sv wwk_edac_regs.sv wwk_edac.sv wwk_edac_ram.sv wwk_edac_check.sv wwk_edac_formal.sv
wb1: read_slang -D FORMAL -D SYNTHESIS -D EDAC_FREE_RAM -G Tmr=0 -G Banks=1 -G BankWords=2 -G ScrubStarve=2 --top wwk_edac_formal wwk_pkg.sv wwk_hsiao_pkg.sv wwk_secded_pkg.sv wwk_edac_pkg.sv wwk_tmr_reg.sv wwk_parity_reg.sv wwk_apb_slave.sv wwk_reg_disagree.sv wwk_reg_counters.sv wwk_reg_irq.sv wwk_edac_issue.sv wwk_edac_decode.sv wwk_edac_scrub.sv wwk_edac_rsp.sv wwk_edac_regs.sv wwk_edac.sv wwk_edac_ram.sv wwk_edac_check.sv wwk_edac_formal.sv
wb2: read_slang -D FORMAL -D SYNTHESIS -D EDAC_FREE_RAM -G Tmr=0 -G Banks=2 -G BankWords=2 -G ScrubStarve=3 --top wwk_edac_formal wwk_pkg.sv wwk_hsiao_pkg.sv wwk_secded_pkg.sv wwk_edac_pkg.sv wwk_tmr_reg.sv wwk_parity_reg.sv wwk_apb_slave.sv wwk_reg_disagree.sv wwk_reg_counters.sv wwk_reg_irq.sv wwk_edac_issue.sv wwk_edac_decode.sv wwk_edac_scrub.sv wwk_edac_rsp.sv wwk_edac_regs.sv wwk_edac.sv wwk_edac_ram.sv wwk_edac_check.sv wwk_edac_formal.sv
bug: read_slang -D FORMAL -D SYNTHESIS -D EDAC_FREE_RAM -G Tmr=0 -G Banks=2 -G BankWords=2 -G ScrubStarve=2 --top wwk_edac_formal wwk_pkg.sv wwk_hsiao_pkg.sv wwk_secded_pkg.sv wwk_edac_pkg.sv wwk_tmr_reg.sv wwk_parity_reg.sv wwk_apb_slave.sv wwk_reg_disagree.sv wwk_reg_counters.sv wwk_reg_irq.sv wwk_edac_issue.sv wwk_edac_decode.sv wwk_edac_scrub.sv wwk_edac_rsp.sv wwk_edac_regs.sv wwk_edac.sv wwk_edac_ram.sv wwk_edac_check.sv wwk_edac_formal.sv
bugdata: read_slang -D FORMAL -D SYNTHESIS -D EDAC_NARROW=4 -G Tmr=0 -G Banks=1 -G BankWords=2 -G ScrubStarve=2 --top wwk_edac_formal wwk_pkg.sv wwk_hsiao_pkg.sv wwk_secded_pkg.sv wwk_edac_pkg.sv wwk_tmr_reg.sv wwk_parity_reg.sv wwk_apb_slave.sv wwk_reg_disagree.sv wwk_reg_counters.sv wwk_reg_irq.sv wwk_edac_issue.sv wwk_edac_decode.sv wwk_edac_scrub.sv wwk_edac_rsp.sv wwk_edac_regs.sv wwk_edac.sv wwk_edac_ram.sv wwk_edac_check.sv wwk_edac_formal.sv
code: prep -top wwk_edac_code_formal
~code: prep -top wwk_edac_formal
bug: chformal -remove c:*read_as_written_p c:*no_excuse_p
data1: chformal -remove c:*response_requested_p c:*response_room_p c:*response_in_time_p c:*writeback_* c:*scrub_* c:*merge_before_read_p
data2: chformal -remove c:*response_requested_p c:*response_room_p c:*response_in_time_p c:*writeback_* c:*scrub_* c:*merge_before_read_p
order1: chformal -remove c:*read_as_written_p c:*no_excuse_p c:*writeback_* c:*scrub_* c:*response_ordered_p c:*merge_before_read_p
order2: chformal -remove c:*read_as_written_p c:*no_excuse_p c:*writeback_* c:*scrub_* c:*response_ordered_p c:*merge_before_read_p
wb1: chformal -remove c:*read_as_written_p c:*no_excuse_p c:*response_*
wb2: chformal -remove c:*read_as_written_p c:*no_excuse_p c:*response_*

[files]
../../rtl/wwk_pkg.sv
../../rtl/wwk_hsiao_pkg.sv
../../rtl/wwk_secded_pkg.sv
../../rtl/wwk_edac_pkg.sv
../../rtl/wwk_tmr_reg.sv
../../rtl/wwk_parity_reg.sv
../../rtl/wwk_apb_slave.sv
../../rtl/wwk_reg_disagree.sv
../../rtl/wwk_reg_counters.sv
../../rtl/wwk_reg_irq.sv
../../rtl/wwk_edac_issue.sv
../../rtl/wwk_edac_decode.sv
../../rtl/wwk_edac_scrub.sv
../../rtl/wwk_edac_rsp.sv
../../rtl/wwk_edac_regs.sv
../../rtl/wwk_edac.sv
wwk_edac_ram.sv
wwk_edac_check.sv
wwk_edac_formal.sv
wwk_edac_code_formal.sv
