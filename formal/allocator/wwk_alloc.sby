[tasks]
own
intake
list
select
order
progress
aging
count
gap
budget
deadline
bound
count4
gap4
budget4
deadline4
bound4
reach

[options]
own: mode prove
intake: mode prove
list: mode prove
select: mode prove
select: depth 3
order: mode prove
progress: mode prove
aging: mode prove
count: mode prove
gap: mode prove
budget: mode prove
deadline: mode prove
deadline: depth 4
bound: mode prove
count4: mode prove
gap4: mode prove
budget4: mode prove
deadline4: mode prove
deadline4: depth 4
bound4: mode prove
reach: mode cover
reach: depth 30

[engines]
own: abc pdr
intake: abc pdr
list: abc pdr
select: smtbmc yices
order: abc pdr
progress: abc pdr
aging: abc pdr
count: abc pdr
gap: abc pdr
budget: abc pdr
deadline: smtbmc yices
bound: abc pdr
count4: abc pdr
gap4: abc pdr
budget4: abc pdr
deadline4: smtbmc yices
bound4: abc pdr
reach: smtbmc boolector

[script]
own: read_slang -D FORMAL -D SYNTHESIS --top wwk_alloc_formal wwk_pkg.sv wwk_tmr_reg.sv wwk_parity_reg.sv wwk_find_first.sv wwk_alloc_grant.sv wwk_alloc_list.sv wwk_alloc_rotate.sv wwk_allocator.sv wwk_alloc_formal.sv
intake: read_slang -D FORMAL -D SYNTHESIS -D ALLOC_OWNERSHIP=assume -D ALLOC_INTAKE=assert --top wwk_alloc_formal wwk_pkg.sv wwk_tmr_reg.sv wwk_parity_reg.sv wwk_find_first.sv wwk_alloc_grant.sv wwk_alloc_list.sv wwk_alloc_rotate.sv wwk_allocator.sv wwk_alloc_formal.sv
list: read_slang -D FORMAL -D SYNTHESIS -D ALLOC_OWNERSHIP=assume -D ALLOC_INTAKE=assume -D ALLOC_LIST=assert --top wwk_alloc_formal wwk_pkg.sv wwk_tmr_reg.sv wwk_parity_reg.sv wwk_find_first.sv wwk_alloc_grant.sv wwk_alloc_list.sv wwk_alloc_rotate.sv wwk_allocator.sv wwk_alloc_formal.sv
select: read_slang -D FORMAL -D SYNTHESIS -D ALLOC_OWNERSHIP=assume -D ALLOC_INTAKE=assume -D ALLOC_LIST=assume -D ALLOC_SELECT=assert --top wwk_alloc_formal wwk_pkg.sv wwk_tmr_reg.sv wwk_parity_reg.sv wwk_find_first.sv wwk_alloc_grant.sv wwk_alloc_list.sv wwk_alloc_rotate.sv wwk_allocator.sv wwk_alloc_formal.sv
order: read_slang -D FORMAL -D SYNTHESIS -D ALLOC_OWNERSHIP=assume -D ALLOC_INTAKE=assume -D ALLOC_LIST=assume -D ALLOC_SELECT=assume -D ALLOC_ORDER=assert --top wwk_alloc_formal wwk_pkg.sv wwk_tmr_reg.sv wwk_parity_reg.sv wwk_find_first.sv wwk_alloc_grant.sv wwk_alloc_list.sv wwk_alloc_rotate.sv wwk_allocator.sv wwk_alloc_formal.sv
progress: read_slang -D FORMAL -D SYNTHESIS -D ALLOC_OWNERSHIP=assume -D ALLOC_INTAKE=assume -D ALLOC_LIST=assume -D ALLOC_SELECT=assume -D ALLOC_PROGRESS=assert --top wwk_alloc_formal wwk_pkg.sv wwk_tmr_reg.sv wwk_parity_reg.sv wwk_find_first.sv wwk_alloc_grant.sv wwk_alloc_list.sv wwk_alloc_rotate.sv wwk_allocator.sv wwk_alloc_formal.sv
aging: read_slang -D FORMAL -D SYNTHESIS -D ALLOC_OWNERSHIP=assume -D ALLOC_ORDER=assume -D ALLOC_INTAKE=assume -D ALLOC_AGING=assert --top wwk_alloc_formal wwk_pkg.sv wwk_tmr_reg.sv wwk_parity_reg.sv wwk_find_first.sv wwk_alloc_grant.sv wwk_alloc_list.sv wwk_alloc_rotate.sv wwk_allocator.sv wwk_alloc_formal.sv
count: read_slang -D FORMAL -D SYNTHESIS -D ALLOC_ABSTRACT -D ALLOC_FAIR -D ALLOC_OWNERSHIP=assume -D ALLOC_COUNT=assert -G HoldLimit=2 --top wwk_alloc_formal wwk_pkg.sv wwk_alloc_formal.sv
gap: read_slang -D FORMAL -D SYNTHESIS -D ALLOC_ABSTRACT -D ALLOC_FAIR -D ALLOC_OWNERSHIP=assume -D ALLOC_PROGRESS=assume -D ALLOC_COUNT=assume -D ALLOC_GAP=assert -G HoldLimit=2 --top wwk_alloc_formal wwk_pkg.sv wwk_alloc_formal.sv
budget: read_slang -D FORMAL -D SYNTHESIS -D ALLOC_ABSTRACT -D ALLOC_FAIR -D ALLOC_OWNERSHIP=assume -D ALLOC_ORDER=assume -D ALLOC_AGING=assume -D ALLOC_COUNT=assume -D ALLOC_BUDGET=assert -G HoldLimit=2 --top wwk_alloc_formal wwk_pkg.sv wwk_alloc_formal.sv
deadline: read_slang -D FORMAL -D SYNTHESIS -D ALLOC_ABSTRACT -D ALLOC_FAIR -D ALLOC_OWNERSHIP=assume -D ALLOC_ORDER=assume -D ALLOC_AGING=assume -D ALLOC_COUNT=assume -D ALLOC_GAP=assume -D ALLOC_BUDGET=assume -D ALLOC_DEADLINE=assert -G HoldLimit=2 --top wwk_alloc_formal wwk_pkg.sv wwk_alloc_formal.sv
bound: read_slang -D FORMAL -D SYNTHESIS -D ALLOC_ABSTRACT -D ALLOC_FAIR -D ALLOC_OWNERSHIP=assume -D ALLOC_ORDER=assume -D ALLOC_AGING=assume -D ALLOC_COUNT=assume -D ALLOC_GAP=assume -D ALLOC_BUDGET=assume -D ALLOC_DEADLINE=assume -D ALLOC_BOUND=assert -G HoldLimit=2 --top wwk_alloc_formal wwk_pkg.sv wwk_alloc_formal.sv
count4: read_slang -D FORMAL -D SYNTHESIS -D ALLOC_ABSTRACT -D ALLOC_FAIR -D ALLOC_OWNERSHIP=assume -D ALLOC_COUNT=assert -G HoldLimit=4 --top wwk_alloc_formal wwk_pkg.sv wwk_alloc_formal.sv
gap4: read_slang -D FORMAL -D SYNTHESIS -D ALLOC_ABSTRACT -D ALLOC_FAIR -D ALLOC_OWNERSHIP=assume -D ALLOC_PROGRESS=assume -D ALLOC_COUNT=assume -D ALLOC_GAP=assert -G HoldLimit=4 --top wwk_alloc_formal wwk_pkg.sv wwk_alloc_formal.sv
budget4: read_slang -D FORMAL -D SYNTHESIS -D ALLOC_ABSTRACT -D ALLOC_FAIR -D ALLOC_OWNERSHIP=assume -D ALLOC_ORDER=assume -D ALLOC_AGING=assume -D ALLOC_COUNT=assume -D ALLOC_BUDGET=assert -G HoldLimit=4 --top wwk_alloc_formal wwk_pkg.sv wwk_alloc_formal.sv
deadline4: read_slang -D FORMAL -D SYNTHESIS -D ALLOC_ABSTRACT -D ALLOC_FAIR -D ALLOC_OWNERSHIP=assume -D ALLOC_ORDER=assume -D ALLOC_AGING=assume -D ALLOC_COUNT=assume -D ALLOC_GAP=assume -D ALLOC_BUDGET=assume -D ALLOC_DEADLINE=assert -G HoldLimit=4 --top wwk_alloc_formal wwk_pkg.sv wwk_alloc_formal.sv
bound4: read_slang -D FORMAL -D SYNTHESIS -D ALLOC_ABSTRACT -D ALLOC_FAIR -D ALLOC_OWNERSHIP=assume -D ALLOC_ORDER=assume -D ALLOC_AGING=assume -D ALLOC_COUNT=assume -D ALLOC_GAP=assume -D ALLOC_BUDGET=assume -D ALLOC_DEADLINE=assume -D ALLOC_BOUND=assert -G HoldLimit=4 --top wwk_alloc_formal wwk_pkg.sv wwk_alloc_formal.sv
reach: read_slang -D FORMAL -D SYNTHESIS -D ALLOC_FAIR --top wwk_alloc_formal wwk_pkg.sv wwk_tmr_reg.sv wwk_parity_reg.sv wwk_find_first.sv wwk_alloc_grant.sv wwk_alloc_list.sv wwk_alloc_rotate.sv wwk_allocator.sv wwk_alloc_formal.sv
prep -top wwk_alloc_formal

[files]
../../rtl/wwk_pkg.sv
../../rtl/wwk_tmr_reg.sv
../../rtl/wwk_parity_reg.sv
../../rtl/wwk_find_first.sv
../../rtl/wwk_alloc_grant.sv
../../rtl/wwk_alloc_list.sv
../../rtl/wwk_alloc_rotate.sv
../../rtl/wwk_allocator.sv
wwk_alloc_formal.sv
