# Allocator at four ports. Every task but reach is an unbounded proof by abc pdr. The wrapper
# tracks one input, a free constant, so each property holds for every input.
#
# own       no output has two owners, no input owns two outputs, grants go only to loaded,
#           masked, free and up ports
# order     a younger request passes a waiting one only as a high-priority request passing a
#           low one (ownership assumed)
# progress  a port is granted only if it was free at selection, and a selection with a free
#           port always ends in a grant unless a link fell (ownership assumed)
# bound     a high-priority request with a port of its mask that stays up and enabled is
#           granted within GrantBoundHigh plus two cycles for every link fall during its wait.
#           The allocator is replaced by free responses under the three proved properties, and
#           owners release an output within two cycles (HoldLimit=2, 22 cycles with no fall).
# reach     covers on the allocator, bounded model check to depth 30
#
# Run by hand, not part of the make target because neither decides within its time limit:
# aging      a low request is passed by at most AgingLimit + 2 younger requests
# bound_low  the grant bound of low requests, composed as in bound with aging assumed

[tasks]
own
order
progress
bound
reach
aging
bound_low

[options]
own: mode prove
order: mode prove
progress: mode prove
bound: mode prove
reach: mode cover
reach: depth 30
aging: mode prove
bound_low: mode prove

[engines]
own: abc pdr
order: abc pdr
progress: abc pdr
bound: abc pdr
reach: smtbmc boolector
aging: abc pdr
bound_low: abc pdr

[script]
own: read_slang -D FORMAL -D SYNTHESIS --top wwk_alloc_formal wwk_pkg.sv wwk_tmr_reg.sv wwk_find_first.sv wwk_alloc_grant.sv wwk_alloc_list.sv wwk_alloc_rotate.sv wwk_allocator.sv wwk_alloc_formal.sv
order: read_slang -D FORMAL -D SYNTHESIS -D ALLOC_OWNED -D ALLOC_ORDER --top wwk_alloc_formal wwk_pkg.sv wwk_tmr_reg.sv wwk_find_first.sv wwk_alloc_grant.sv wwk_alloc_list.sv wwk_alloc_rotate.sv wwk_allocator.sv wwk_alloc_formal.sv
progress: read_slang -D FORMAL -D SYNTHESIS -D ALLOC_OWNED -D ALLOC_PROGRESS --top wwk_alloc_formal wwk_pkg.sv wwk_tmr_reg.sv wwk_find_first.sv wwk_alloc_grant.sv wwk_alloc_list.sv wwk_alloc_rotate.sv wwk_allocator.sv wwk_alloc_formal.sv
bound: read_slang -D FORMAL -D SYNTHESIS -D ALLOC_OWNED -D ALLOC_PROVED -D ALLOC_ORDER -D ALLOC_PROGRESS -D ALLOC_FAIR -D ALLOC_HIGH -D ALLOC_ABSTRACT -G HoldLimit=2 --top wwk_alloc_formal wwk_pkg.sv wwk_alloc_formal.sv
reach: read_slang -D FORMAL -D SYNTHESIS -D ALLOC_FAIR --top wwk_alloc_formal wwk_pkg.sv wwk_tmr_reg.sv wwk_find_first.sv wwk_alloc_grant.sv wwk_alloc_list.sv wwk_alloc_rotate.sv wwk_allocator.sv wwk_alloc_formal.sv
aging: read_slang -D FORMAL -D SYNTHESIS -D ALLOC_OWNED -D ALLOC_AGING --top wwk_alloc_formal wwk_pkg.sv wwk_tmr_reg.sv wwk_find_first.sv wwk_alloc_grant.sv wwk_alloc_list.sv wwk_alloc_rotate.sv wwk_allocator.sv wwk_alloc_formal.sv
bound_low: read_slang -D FORMAL -D SYNTHESIS -D ALLOC_OWNED -D ALLOC_PROVED -D ALLOC_ORDER -D ALLOC_PROGRESS -D ALLOC_AGING -D ALLOC_FAIR -D ALLOC_ABSTRACT -G HoldLimit=2 --top wwk_alloc_formal wwk_pkg.sv wwk_alloc_formal.sv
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
