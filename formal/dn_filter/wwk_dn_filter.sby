[tasks]
prove2
prove3
prove4
plain2
plain3
plain4
reach
bug

[options]
prove2: mode prove
prove3: mode prove
prove4: mode prove
plain2: mode prove
plain3: mode prove
plain4: mode prove
reach: mode cover
reach: depth 24
bug: mode bmc
bug: depth 24

[engines]
prove2: abc pdr
prove3: abc pdr
prove4: abc pdr
plain2: abc pdr
plain3: abc pdr
plain4: abc pdr
reach: smtbmc boolector
bug: smtbmc yices

[script]
prove2: read_slang -D FORMAL -D SYNTHESIS -G Entries=2 --top wwk_dn_filter_formal wwk_pkg.sv wwk_dn_pkg.sv wwk_tmr_reg.sv wwk_parity_reg.sv wwk_dn_filter.sv wwk_dn_filter_check.sv wwk_dn_filter_formal.sv
prove3: read_slang -D FORMAL -D SYNTHESIS -G Entries=3 --top wwk_dn_filter_formal wwk_pkg.sv wwk_dn_pkg.sv wwk_tmr_reg.sv wwk_parity_reg.sv wwk_dn_filter.sv wwk_dn_filter_check.sv wwk_dn_filter_formal.sv
prove4: read_slang -D FORMAL -D SYNTHESIS -G Entries=4 --top wwk_dn_filter_formal wwk_pkg.sv wwk_dn_pkg.sv wwk_tmr_reg.sv wwk_parity_reg.sv wwk_dn_filter.sv wwk_dn_filter_check.sv wwk_dn_filter_formal.sv
plain2: read_slang -D FORMAL -D SYNTHESIS -G Entries=2 -G Tmr=0 --top wwk_dn_filter_formal wwk_pkg.sv wwk_dn_pkg.sv wwk_tmr_reg.sv wwk_parity_reg.sv wwk_dn_filter.sv wwk_dn_filter_check.sv wwk_dn_filter_formal.sv
plain3: read_slang -D FORMAL -D SYNTHESIS -G Entries=3 -G Tmr=0 --top wwk_dn_filter_formal wwk_pkg.sv wwk_dn_pkg.sv wwk_tmr_reg.sv wwk_parity_reg.sv wwk_dn_filter.sv wwk_dn_filter_check.sv wwk_dn_filter_formal.sv
plain4: read_slang -D FORMAL -D SYNTHESIS -G Entries=4 -G Tmr=0 --top wwk_dn_filter_formal wwk_pkg.sv wwk_dn_pkg.sv wwk_tmr_reg.sv wwk_parity_reg.sv wwk_dn_filter.sv wwk_dn_filter_check.sv wwk_dn_filter_formal.sv
reach: read_slang -D FORMAL -D SYNTHESIS -G Entries=4 --top wwk_dn_filter_formal wwk_pkg.sv wwk_dn_pkg.sv wwk_tmr_reg.sv wwk_parity_reg.sv wwk_dn_filter.sv wwk_dn_filter_check.sv wwk_dn_filter_formal.sv
bug: read_slang -D FORMAL -D SYNTHESIS -D DN_FILTER_NO_LEMMAS -G Entries=2 --top wwk_dn_filter_formal wwk_pkg.sv wwk_dn_pkg.sv wwk_tmr_reg.sv wwk_parity_reg.sv wwk_dn_filter.sv wwk_dn_filter_check.sv wwk_dn_filter_formal.sv
prep -top wwk_dn_filter_formal

[files]
../../rtl/wwk_pkg.sv
../../rtl/wwk_dn_pkg.sv
../../rtl/wwk_tmr_reg.sv
../../rtl/wwk_parity_reg.sv
../../rtl/wwk_dn_filter.sv
wwk_dn_filter_check.sv
wwk_dn_filter_formal.sv
