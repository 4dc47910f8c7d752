Wewak-RTR design
================

The router is built around 17 input ports, one shared routing table, one allocator, a
crossbar and 17 output ports. Port 0 is internal: output 0 feeds the command parser of the
configuration port, and the parser's replies enter input 0. A time-code distributor and a
fault manager sit beside the packet path.

.. code-block:: text

    codec rx 1..16 -> input port x17 --lookup--> routing table (RAM behind wwk_sram_sp)
    replies -------->     |  <------result------'
                          | request (mask, priority)
                          v
                      allocator (age-ordered wait list, one grant per cycle)
                          | owner of each output
                          v
                      crossbar 17x17 -> output port x17 -> codec tx 1..16
                                                 '-> output 0 -> configuration port
    APB4 ----------------------------------------------------> configuration port
    time-codes 1..16 -> time-code distributor -> time-codes 1..16
    TMR, ECC, timeout events -> fault manager -> irq_o

Units
-----

=======================  ======================  ==========================================
Unit                     Module                  Job
=======================  ======================  ==========================================
Package                  wwk_pkg                 configuration struct, character, request
                                                 and response types
Input port (x17)         wwk_input_port          4-character buffer, header decode at entry,
                                                 lookup, request, forwarding, spill, timeout
Routing table            wwk_route_table         lookup arbitration, RAM port order,
                                                 reset-time clear, configuration access
RAM wrapper              wwk_sram_sp             behavioral model, or the ASAP7
                                                 fakeram7_256x32 macro in synthesis
Allocator                wwk_allocator           request slots, age-ordered list, select and
                                                 grant stages, output ownership
Crossbar                 wwk_crossbar            17 character multiplexers by owner
Output port (x17)        wwk_output_port         2-character buffer, EEP on abandon, flush on
                                                 link loss
Configuration port       wwk_config_port         register file, APB4 slave, command parser
                                                 and reply builder
Time-code distributor    wwk_timecode            sequence check and fan-out
Fault manager            wwk_fault_manager       counters, sticky flags, interrupt
TMR register             wwk_tmr_reg             three replicas, vote, write-back, flags
Top                      wwk_router              wiring
=======================  ======================  ==========================================

Pipeline
--------

Cycle 0 is the cycle in which a header is accepted on rx. The header is decoded from the rx
pins in that cycle, so the SDC gives the rx inputs a realistic input delay.

=====  ================================================  =========================================
Cycle  Path address                                      Logical address
=====  ================================================  =========================================
0      header decoded, allocator slot loaded             header decoded, lookup request registered
1      slot joins the wait list                          lookup arbitration, RAM address captured
2      select stage registers input and candidates       RAM read, result registered
3      grant stage registers the owner                   result seen, allocator slot loaded
4      first character through the crossbar              slot joins the wait list
5      first character valid on tx                       select
6                                                        grant
7                                                        crossbar
8                                                        first character valid on tx
=====  ================================================  =========================================

The crossbar has no register of its own. Its multiplexers write the output buffers, so a
character popped by an input in cycle t is in its output buffer at the end of cycle t. The
output buffer's room flag is a register that means "fewer than two entries", which sustains one
character per cycle without a path from ``tx_ready_i`` back into the inputs.

Input port
----------

The receive side writes accepted characters into the 4-entry buffer and decodes each header as
it arrives. Path headers are not stored. A logical header is stored as the first character of
its packet and is dropped at the head if its entry has the delete bit. ``rx_ready_o`` is a
register. The receive side holds one decoded header at a time, and after an end marker it
lowers ready until the held header is granted or disposed of.

The forward side owns at most one output. It presents the allocator request for the next packet
(``arm``) only after the previous end marker has been popped or discarded, because an input that
owned two outputs at once could send a tail to the wrong port (DR-1). The slot itself is loaded
as soon as the header is decoded or looked up, so the mask is stored only in the allocator.

Allocator
---------

Each input has one slot (valid, priority, mask with one parity bit). Intake appends at most one
slot per cycle to the age-ordered list. The select stage computes eligibility per input, muxes
it to list positions and runs a tree find-first for the oldest eligible high-priority entry,
else the oldest eligible low-priority entry. It registers the chosen input index and its
candidate vector. The grant stage picks the first candidate port that is still free and up,
cyclically from the port after the last grant, and removes the entry.

The select stage sees the list as the grant stage leaves it. The entry being granted and entries
withdrawn in the same cycle are excluded, and the port being granted is masked out of the free
vector (DR-5, DR-9). A grant wins over any removal of the same slot in that cycle.

Ownership of each output (free, owned, closing) is held here and read by the crossbar. An owned
output is released when its owner's end marker is written, and a closing output when its EEP is
written.

Output port
-----------

The output writes EEP after what it holds when its owner abandons the packet (closing), and it
is released once the EEP is written. On link loss it always flushes its buffer. If it is owned
at that moment, it drops the owner's characters until the end marker or the abandon (DR-3).

TMR
---

Every control register sits in a ``wwk_tmr_reg``. All three replicas load the same next value,
computed from the voted value, so a single upset is repaired at the next edge. The wrapper marks
the replicas to be kept, because synthesis would merge registers with identical inputs.

Three kinds of state are not triplicated:

* Allocator slot masks carry one parity bit. A slot whose parity fails is withdrawn and its
  input issues the request again, so no packet is lost.
* Fairness pointers (lookup round-robin, intake round-robin, grant rotation) and the scrub
  pointer and timer. An upset there only changes which eligible party goes first. Each pointer
  is clamped to a legal value before use, so an upset can never leave it out of range.
* Character data bits of the buffers, status counters and sticky flags, which are data.

The flag bit of every buffer entry is control, not data. A flipped end-marker flag would
misalign every later packet of the input with its header, so these flags are triplicated.

Protected bits
~~~~~~~~~~~~~~

The table gives the protected bits of each unit, all instances together, and the cells that
TMR adds, as measured by ``make synth`` (per-unit runs that keep each unit as its own module).

=====================  ==============  =======================================================
Unit                   Protected bits  Contents
=====================  ==============  =======================================================
Input port (x17)       612             36 each: receive, request and forward states, ready,
                                       buffer pointers, the four entry flags, held header,
                                       delete flag, target, timeout count
Allocator              359             slot valid, listed and priority, wait list, select
                                       registers, ownership and owners, aging count, sampled
                                       link state, response registers
Output port (x17)      84              buffer count, the two entry flags, drop mode
Configuration port     90              control registers, prescaler, table request, command
                                       parser state, reply valid
Routing table          38              clear index, configuration age, access and answer
                                       stages, scrub write-back
Time-code distributor  8               last code
Total                  1,191
=====================  ==============  =======================================================

Each protected bit costs about six cells (two extra flops, the vote and a share of the flag
logic). The disagreement flags are formed once per register rather than once per bit to save
area. Under a single upset they still name the odd replica. When two replicas are upset in
different bits of one register in the same cycle, replica b is blamed.

The TMR build is 1.37 times the plain build against a limit of 1.20, so the budget is missed
(see the known issues in the README). Meeting it would take the protected bits down to about
650, for example by holding the owner of each output only in the input ports and deriving the
crossbar select from them.

Link state in the allocator
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The codec pins reach the allocator late in the cycle, so the select stage and the grant
stage's port choice read link state sampled one cycle earlier. The live link only qualifies
the grant. A port whose link has just gone down is therefore never granted. If the chosen port
went down in the grant cycle, nothing is granted and nothing is selected in that cycle, so that
a younger request cannot take a port that the stopped older request lists.
