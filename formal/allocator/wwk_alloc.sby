[tasks]
own
bound
reach

[options]
own: mode prove
bound: mode prove
bound: timeout 270
reach: mode cover
reach: depth 30

[engines]
own: abc pdr
bound: abc pdr
reach: smtbmc boolector

[script]
own: read_slang -D FORMAL -D SYNTHESIS --top wwk_alloc_formal wwk_pkg.sv wwk_tmr_reg.sv wwk_find_first.sv wwk_alloc_grant.sv wwk_alloc_list.sv wwk_alloc_rotate.sv wwk_allocator.sv wwk_alloc_formal.sv
bound: read_slang -D FORMAL -D SYNTHESIS -D ALLOC_LEMMAS -D ALLOC_FAIR --top wwk_alloc_formal wwk_pkg.sv wwk_tmr_reg.sv wwk_find_first.sv wwk_alloc_grant.sv wwk_alloc_list.sv wwk_alloc_rotate.sv wwk_allocator.sv wwk_alloc_formal.sv
reach: read_slang -D FORMAL -D SYNTHESIS -D ALLOC_FAIR --top wwk_alloc_formal wwk_pkg.sv wwk_tmr_reg.sv wwk_find_first.sv wwk_alloc_grant.sv wwk_alloc_list.sv wwk_alloc_rotate.sv wwk_allocator.sv wwk_alloc_formal.sv
prep -top wwk_alloc_formal

[files]
../../rtl/wwk_pkg.sv
../../rtl/wwk_tmr_reg.sv
../../rtl/wwk_find_first.sv
../../rtl/wwk_alloc_grant.sv
../../rtl/wwk_alloc_list.sv
../../rtl/wwk_alloc_rotate.sv
../../rtl/wwk_allocator.sv
wwk_alloc_formal.sv
