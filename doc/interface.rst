Wewak-RTR interface
===================

Wewak-RTR is a wormhole packet router with 16 link ports (1 to 16) and an internal
configuration port (0). Every link port meets a codec over a character interface. A packet
entering on one port is switched whole to one output chosen from its first character, the
header. The host reaches the single register file over APB4, and the network reaches the same
registers through command packets addressed to port 0.

This document gives what is seen at the ports and registers. It is the reference for the
Python model and the tests.

Ports
-----

There is one clock and one asynchronous active-low reset. Vectors of link signals are indexed
by port number, so ``rx_char_i[5]`` belongs to port 5. In the flat vector, port p occupies
bits ``9*(p-1)+8`` down to ``9*(p-1)`` of ``rx_char_i`` and ``tx_char_o``, and bits
``8*(p-1)+7`` down to ``8*(p-1)`` of ``tc_code_i`` and ``tc_code_o``.

================  ====  =========  ==========================================================
Port              Dir   Width      Meaning
================  ====  =========  ==========================================================
clk_i             in    1          clock, 400 MHz
rst_ni            in    1          asynchronous reset, active low, released synchronously
rx_char_i         in    16 x 9     character from the codec
rx_valid_i        in    16         the codec offers ``rx_char_i``
rx_ready_o        out   16         the router takes it at the rising edge
tx_char_o         out   16 x 9     character to the codec
tx_valid_o        out   16         the router offers ``tx_char_o``
tx_ready_i        in    16         the codec takes it at the rising edge
link_up_i         in    16         the codec's link is running
link_err_i        in    16         one-cycle pulse, the codec detected a link error
tc_valid_i        in    16         a time-code arrived on the link in this cycle
tc_code_i         in    16 x 8     bits 7:6 flags, bits 5:0 count
tc_valid_o        out   16         a time-code is to be sent on the link in this cycle
tc_code_o         out   16 x 8     as ``tc_code_i``
apb_req_i         in    struct     psel, penable, pwrite, pprot[2:0], paddr[11:0],
                                   pwdata[31:0], pstrb[3:0], packed in that order
apb_rsp_o         out   struct     pready, prdata[31:0], pslverr, packed in that order
irq_o             out   1          interrupt, registered
================  ====  =========  ==========================================================

The request and response structs are type parameters of the top level (``apb_req_t`` and
``apb_rsp_t``) with the layout above as default. The configuration struct ``Cfg`` holds the
build options. Two defines select the shipped builds:

===================  ===========================================================
Define               Effect
===================  ===========================================================
WWK_TMR_OFF          control registers are single flops, disagreement counters stay 0
WWK_TIMECODE_OFF     no time-code distributor, ``tc_valid_o`` and ``tc_code_o`` are
                     tied low and TIMECODE reads 0
===================  ===========================================================

Characters
----------

A character has 9 bits. With bit 8 (the flag) clear, bits 7:0 are a data byte. With the flag
set, the character is an end marker: bit 0 clear is EOP, bit 0 set is EEP. The router sends end
markers with bits 7:1 clear and ignores bits 7:1 of received end markers.

A transfer happens at a rising edge where valid and ready are both high. Valid may rise
without waiting for ready, and a character once offered stays until it is taken, unless the
link goes down. ``rx_ready_o`` and ``tx_valid_o`` are decoded from registers only, so no
input pin reaches them in the same cycle.

Packets and headers
-------------------

A packet is every character up to and including its end marker. The first character is the
header:

==============  ===================  ======================================================
First char      Class                Outcome
==============  ===================  ======================================================
0               path, port 0         deleted, packet goes to the configuration port
1 to 16         path                 deleted, packet goes to that port
17 to 31, 255   invalid              discarded through its end marker, invalid flag set
32 to 254       logical              routed by the table entry for the header
EOP or EEP      empty packet         discarded, no flag
==============  ===================  ======================================================

Each of the 224 table entries (header 32 to 255, entry 223 is never used) holds a 17-bit port
mask, a delete bit and a priority bit. A logical packet loses its header only if the delete bit
is set. Path packets have low priority, and logical packets take the entry's priority.

The effective mask of a packet is its path target or its table mask, ANDed with the port
enables, and without port 0 for a packet that enters on port 0 (a command reply). A packet
whose effective mask is empty is discarded through its end marker and sets the invalid flag of
its input. A logical packet leaves on exactly one port of its effective mask, which the router
chooses.

A header followed directly by EOP is a valid packet. A path packet or a deleting logical
packet then leaves as a lone EOP, and a logical packet without deletion leaves as its header
and EOP.

Packets from one input to one output leave in the order they arrived. Packets from different
inputs meeting on one output are ordered by the allocation rules below.

Allocation
----------

An input claims an output before it forwards the first character of a packet and keeps it
until the end marker has passed, so a packet never stalls halfway for want of a port. An input
holds at most one output at a time. It decodes and looks up the next header while the previous
packet drains, but requests the next output only after the previous end marker has left.

Waiting requests are kept in order of arrival, at two priority levels. Each cycle at most one
request is granted one port of its effective mask that is free, link-up and enabled. Among the
eligible ports the search starts at the port after the last port granted and wraps. The router
keeps this rule:

* No port is granted while an older waiting request of equal or higher priority lists it
  among the ports that are free, up and enabled.

To bound the wait of low-priority requests, the router counts grants to high-priority requests
while a low-priority request waits. After four such grants every low-priority request waiting
at that moment is promoted to high priority, in its place in arrival order. The count restarts
only at a promotion. A request with a port in its mask that is enabled and up is therefore
always served.

A request whose port is enabled but down waits until the link returns or the timeout fires.

Latency and throughput
----------------------

Cycle 0 is the cycle in which a header transfers on rx. With the output idle and no other
request or lookup contending, the first character of the packet is valid on tx in cycle 5 for a
path address and in cycle 8 for a logical address. A packet whose next character already waits
in its input when its output is granted has that character valid on tx two cycles after the
grant. Each output moves one character per cycle while its codec takes one per cycle, and each
input accepts one per cycle while its packet flows. Between two packets of one input, its
output is idle for about four cycles.

Disabled ports
--------------

All ports are enabled after reset, and port 0 cannot be disabled.

* A disabled port's input discards every packet whose header arrives while it is disabled,
  without a flag. A packet already past its header completes.
* A disabled port is left out of every effective mask formed while it is disabled. A disable
  leaves a port out of a waiting request's choice only while the port is disabled.
* A disable that empties the mask of a waiting request discards that packet and sets the
  invalid flag of its input. A request granted in the same cycle keeps its grant and is
  forwarded normally.
* An output of a disabled port finishes the packet it is carrying.

Link loss
---------

The codec pulses ``link_err_i`` when it detects an error and then holds ``link_up_i`` low from
the next cycle until it has restarted the link. The router treats the pulse like the fall of
``link_up_i``. After a link loss the codec offers nothing more of the packet it was
delivering, so the next character it offers is a header.

* Input side: if the loss falls inside a received packet (after its header, before its end
  marker), the router ends that packet with EEP. What arrived is forwarded, followed by EEP. A
  character taken in the cycle of the loss belongs to the packet, and the loss acts after it. A
  packet cut right after a deleted header therefore leaves as a lone EEP.
* Output side: the output discards what it holds, including the tail of a finished packet.
  ``tx_valid_o`` is low from the cycle after ``link_err_i`` pulses or ``link_up_i`` falls. In
  the cycle of the loss itself the head character is still offered, and the codec may take or
  ignore it. A packet being sent is cut on the wire without an end marker, and the rest of it
  is dropped inside the router. A port is never granted while its link is down. The allocator chooses a
  request and its port by the link state of the previous cycle and checks the current state
  when it grants, so a port whose link returns can be chosen from the next cycle, and a choice
  whose port has just gone down grants nothing in that cycle. The next packet granted after the
  link returns arrives whole.

Timeout
-------

A prescaler ticks every TIMEOUT_PRESCALE cycles. Each input counts the ticks in which its
active packet made no progress, meaning no character was accepted on rx and none was forwarded.
The active packet is the one the input is forwarding, from its grant until its end marker has
left, or else the oldest packet whose header waits for a grant. When the count reaches
TIMEOUT_LIMIT (0 disables the timeout) the packet is abandoned and the input's timeout flag is
set:

* Before its grant, nothing of the packet leaves. It is discarded through its end marker.
* After its grant, the output sends EEP after the characters it has already taken, and the rest
  of the packet is discarded as it arrives.
* A grant and a timeout in the same cycle resolve to the grant, and the output then sends EEP at
  once.

A timeout of one input never affects another input's packets.

An input that discards a packet (an invalid or disabled destination, a timeout before the
grant, or an uncorrectable lookup) takes its characters until its end marker, however long the
codec takes to send them. It holds no output meanwhile, and no timeout applies to it. Its next
packet starts after that end marker, or after a link loss.

Reset
-----

While ``rst_ni`` is low every ``rx_ready_o``, ``tx_valid_o``, ``tc_valid_o``, ``pready`` and
``irq_o`` is low, so no port accepts a transfer while the logic behind it is in reset. There is
one clock domain and one reset.

``rst_ni`` may fall at any time. Its rise must reach the pin between 25 ps and 875 ps after a
rising edge of ``clk_i``, from a driver as strong as a BUFx2 cell. This is the window in which
layout times the recovery and removal of every flop at both corners, and the interface and the
EDAC controller take the same window.

A reset in mid-traffic drops every packet inside the router. An output in the middle of a
packet stops without an end marker, because the codecs are reset with the router and the link
restart tells the far end.

After reset the table clears itself, one entry per cycle, to mask 0 (every logical address
invalid). Until the sweep ends, lookups and table-window accesses wait. Path-addressed traffic
and all other registers work from the first cycle after reset.

Registers
---------

Registers are 32 bits wide at 12-bit byte addresses (``paddr[1:0]`` is ignored). Register writes
honour PSTRB byte lanes, so a write-one-to-clear bit is cleared only through a strobed lane, a
counter is cleared by a write with at least one strobe set, and a write with PSTRB 0 changes
nothing. Writes to read-only registers are ignored without error. An unmapped address reads 0
and answers with PSLVERR. PPROT is ignored.

==========  ==================  ============  ===========  ==========================================
Offset      Name                Access        Reset        Fields
==========  ==================  ============  ===========  ==========================================
0x000       ID                  RO            0x57574B01   identification
0x004       PORT_ENABLE         RW            0x0001FFFF   bit p enables port p (16:1), bit 0 reads 1
0x008       LINK_STATUS         RO            -            bit p is ``link_up_i`` of port p, bit 0
                                                           reads 1
0x00C       TIMEOUT_PRESCALE    RW            4000         15:0 cycles per tick, 0 acts as 1
0x010       TIMEOUT_LIMIT       RW            8            3:0 ticks, 0 disables
0x014       SCRUB_PERIOD        RW            1024         15:0 cycles between scrub reads, 0 disables
0x018       TIMECODE            RO            0            7:0 last time-code that set the count
0x01C       BUILD               RO            -            bit 0 TMR built, bit 1 time-codes built
0x020       IRQ_STATUS          W1C           0            interrupt causes, see below
0x024       IRQ_ENABLE          RW            0            same bits as IRQ_STATUS
0x028       DISAGREE_0          RO, W clears  0            15:0 cycles charged to replica 0, see below
0x02C       DISAGREE_1          RO, W clears  0            15:0 the same for replica 1
0x030       DISAGREE_2          RO, W clears  0            15:0 the same for replica 2
0x034       ECC_CORRECTED       RO, W clears  0            15:0 corrected table errors
0x038       ECC_UNCORRECTABLE   RO, W clears  0            15:0 uncorrectable table errors
0x03C       ECC_LAST_INDEX      RO            0            7:0 table index of the last error
0x040       TIMEOUT_FLAGS       W1C           0            bit p: input p timed out
0x044       INVALID_FLAGS       W1C           0            bit p: input p discarded a packet for an
                                                           invalid or empty destination
0x048       CMD_DROPPED         RO, W clears  0            15:0 commands dropped without a reply
0x04C       PARITY_ERRORS       RO, W clears  0            15:0 cycles in which a parity check failed
0x400+4i    TABLE[i]            RW            0            entry for header 32+i (i = 0 to 223):
                                                           16:0 mask, 17 delete, 18 high priority
==========  ==================  ============  ===========  ==========================================

Counters saturate at 0xFFFF. "W clears" means a write of any value clears the counter. A clear
in the same cycle as an event leaves the counter at 1.

Interrupt causes, by bit of IRQ_STATUS: 0 replica disagreement, 1 corrected table error,
2 uncorrectable table error, 3 timeout, 4 invalid address, 5 command dropped, 6 parity error. A
bit is set by its event and stays set until it is written with one. ``irq_o`` is the registered
OR of IRQ_STATUS AND IRQ_ENABLE. An event in the same cycle as the write that clears its bit
leaves the bit set.

DISAGREE_0 to DISAGREE_2 count the cycles in which the replicas of some TMR register differ.
Over all TMR registers of the block together, two conditions are formed: replicas 0 and 1
differ in some bit, and replicas 1 and 2 differ in some bit. A cycle with the first alone is
charged to replica 0, with the second alone to replica 2, and with both to replica 1, so at
most one counter moves in a cycle. A single upset of one replica is counted once, in the
counter of that replica, and sets IRQ_STATUS bit 0. Upsets of different replicas in one cycle
are counted once, in the counter named above (replicas 0 and 2 upset in the same cycle, in one
register or in two, count in DISAGREE_1).

PARITY_ERRORS counts the cycles in which at least one parity-protected register failed its
check. These registers hold state that is rewritten every cycle, such as the allocator's slot
masks and the timeout prescaler count, state that is read only to recover from another upset
(the held header of each input), and SCRUB_PERIOD. In a cycle whose check fails the consumer
acts on nothing and decides again, and a counter restarts from zero, so a single parity
failure never loses or alters a packet and can only delay a timeout or a lookup. Every failed
check is counted in the cycle it is seen, and it also sets IRQ_STATUS bit 6. The register and
the bit exist in every build. The build without TMR keeps only the allocator's slot-mask
parity, so there the count moves only after an upset of a slot mask.

An upset of SCRUB_PERIOD is counted once, and the register takes its reset value (1024) at the
next edge. A register write in the same cycle takes effect instead.

When a slot-mask failure makes an input issue its request again and the input's held header
has also failed its check, the packet is discarded through its end marker (or a link loss).
Both failures are counted in PARITY_ERRORS, and INVALID_FLAGS is not set. This takes two
upsets. The one exception is a logical header whose entry deletes it and which still waits in
the input buffer: it is taken from there again and the packet is routed.

A table write whose PSTRB is not 0xF answers with PSLVERR and changes nothing. A table read
that meets an uncorrectable error answers with PSLVERR and data 0. A configuration read
corrects a single-bit error in what it returns but does not count it, and counts no double-bit
error either. Only lookups and the scrubber count.

APB timing
~~~~~~~~~~

The register file performs an APB transfer in its setup cycle (PSEL high, PENABLE low). A read
samples the register, and a write updates it, at the end of that cycle. PREADY, PRDATA and
PSLVERR are driven from flops, so no combinational path runs from ``apb_req_i`` to
``apb_rsp_o``.

==============================  ==============================================================
Transfer                        Response
==============================  ==============================================================
register, or unmapped address   PREADY high in the first access cycle, no wait state
table write with PSTRB not 0xF  PREADY and PSLVERR in the first access cycle, nothing written
table window                    request issued in the setup cycle, PREADY low until the table
                                has answered, then high in the next cycle
==============================  ==============================================================

The table answers within 16 cycles plus the RAM pipeline of the request under any lookup load,
and later only during the reset-time clear, which holds the request until the sweep ends. A
table-window request is issued later than its setup cycle only while a command's table access
is still waiting for its answer. PREADY is low outside access cycles and while ``rst_ni`` is
low.

A master that is not reset with the router can hold an access cycle through a reset, or start
its access cycle in the first cycle after reset. An access cycle that finds no transfer set up
is taken as a setup cycle, so the transfer is performed then and its PREADY comes one cycle
later. A register transfer therefore completes in the second cycle after reset ends, and a
read returns the value after reset.

Concurrent accesses
~~~~~~~~~~~~~~~~~~~

* The register file performs at most one register access per cycle. When an APB setup cycle
  and a command-packet access fall in the same cycle, the APB access is performed first and
  the command access in a later cycle. A command read then returns the value that the APB
  write left, and an APB read returns the value from before the command write.
* An APB read returns the value sampled in its setup cycle, even if a command write changes
  the register before the access cycle ends.
* A command register access waits only in cycles in which an APB access is performed. Every
  setup cycle is followed by an access cycle, so it is never held off for more than one cycle
  at a time. A command table-window access also waits while an APB table-window request waits
  for its answer, and the other way round.
* A lookup and a table write of the same entry are ordered by the cycle in which each reaches
  the RAM. The lookup returns the whole old entry or the whole new one, never a mix. Which one
  it sees is free when the two are issued within the RAM pipeline of each other.
* A write to PORT_ENABLE takes effect for headers decoded in the cycle after the write.

Table errors
~~~~~~~~~~~~

Every table entry is stored with six check bits, which correct a single flipped bit in the
entry and detect two. Errors are found when a lookup or the scrubber reads the entry:

===========================  =======================================  ==================  =======
Found by                     Outcome                                  Counter             IRQ bit
===========================  =======================================  ==================  =======
lookup, one bit in error     packet routed by the corrected entry     ECC_CORRECTED       1
lookup, two bits in error    packet discarded through its end marker  ECC_UNCORRECTABLE   2
scrubber, one bit in error   corrected entry written back             ECC_CORRECTED       1
scrubber, two bits in error  entry left as it is                      ECC_UNCORRECTABLE   2
===========================  =======================================  ==================  =======

Every row also loads ECC_LAST_INDEX with the entry's index (header minus 32). At most one error
is found per cycle. A lookup does not repair the entry, so every lookup of it counts again until
the scrubber or a table write has replaced it. No character of a packet whose lookup met two bit
errors leaves the router, and its input's invalid flag is not set.

A table write is encoded with its check bits when the configuration port takes it, so an upset
of a write that waits for the table reaches the entry as a bit in error and is found like any
other.

The scrubber reads one entry every SCRUB_PERIOD cycles, counted from its previous read, and
takes the entries 0 to 222 in turn (entry 223 is never read). Its first read after reset comes
when the reset-time clear ends. A new SCRUB_PERIOD is loaded at the next scrub read, so the wait
in progress keeps its length. SCRUB_PERIOD 0 stops the scrubber at once, and it reads at once
when it is started again. The scrubber uses the RAM only when no lookup or table-window access
wants it, or after it has waited 16 cycles, so a heavy lookup load stretches the period.

An entry with two bits in error keeps them until it is written, and it is counted again on every
pass. A table write to the entry between the scrub read and the write-back cancels the
write-back, and the entry keeps the written value.

Command packets
---------------

A packet with header 0 reaches the configuration port with the header deleted. Its bytes are:

===========  =============================================================================
Byte         Field
===========  =============================================================================
0            reply path length L, 1 to 8
1 to L       reply path
L+1          opcode, 0x01 read, 0x02 write
L+2, L+3     register byte address, big-endian, bits 15:12 must be 0
L+4 to L+7   data, big-endian, present for reads too
L+8          CRC-8 over bytes 0 to L+7
===========  =============================================================================

The packet then ends with EOP. CRC-8 uses polynomial 0x07, initial value 0, MSB first and no
final XOR. A command write writes all four bytes. Address bits 1:0 are ignored, as on APB.
A command that reaches the configuration port through a logical address is parsed in the same
way, so a logical entry whose mask holds port 0 must delete its header.

The reply is the reply path, then status, opcode, the two address bytes, the four data bytes,
a CRC-8 over these eight bytes, and EOP. It enters input 0 and is routed like any other packet,
so the first reply path byte is its header. The opcode, address and data fields echo bytes
L+1 to L+7 of the command as received (0 where missing), except that a successful read returns
the register value.

=======  ======================================================================
Status   Meaning
=======  ======================================================================
0x00     success
0x01     CRC error
0x02     wrong length (the command had other than L+9 bytes before EOP)
0x03     bad opcode
0x04     address error (unmapped address, or address bits 15:12 set)
0x05     uncorrectable table error on a read
=======  ======================================================================

The length (0x02) is checked first, then the other rows in the order of the table, and the first
check that fails gives the status. A failed command changes nothing. No reply is sent, and
CMD_DROPPED counts, when the command ends with EEP, when L is 0 or above 8, or when the packet
ends before its reply path is complete. A dropped command is not performed.

The configuration port serves one command at a time and holds output 0 while a reply is
pending. A command's register or table access is performed after its EOP has been taken and
before the first character of its reply enters input 0. A reply can wait only on a port that is
enabled but down. It then leaves when the link returns, or input 0's timeout discards it.

Time-codes
----------

The router keeps the last time-code count (reset 0). A code whose count is the last count plus
one, modulo 64, is sent with its flags unchanged to every port that is up and enabled except
the port it came from. It leaves at most 4 cycles after the cycle in which it arrived, and it
sets the count. Any other code only sets the count and is not forwarded.

When several ports present a code in one cycle, each is compared with the last count plus one.
The lowest-numbered in-sequence code is forwarded and sets the count. If none is in sequence,
the lowest-numbered code sets the count. The other codes are dropped. TIMECODE reads the last
code, flags included, that set the count.

Codes are taken from every link port, whatever its enable and link state. Only the ports a code
is sent to are filtered by enable and link state, as sampled when the code is compared. A code is
compared in the cycle after it arrives, and TIMECODE shows it from the cycle after that.

Dual-network interface
----------------------

The dual-network interface (top ``wwk_dual_net``) connects one host to two independent
networks of routers, A and B. Every host packet is sent on both networks, and each packet is
delivered to the host once and whole. The transmit side is cut-through. The receive side is
store-and-forward: each network's copy is written into that network's receive buffer and judged
only when it has ended with EOP, so the two networks never wait on each other. The first copy of
a packet to be judged is delivered, and its twin from the other network is dropped.

.. code-block:: text

    host tx -> transmitter (tag, copy choice, fork, timeout) -> link out A -> network A tx
                                                            -> link out B -> network B tx
    network A rx -> receiver A (buffer) --.          .-- receiver B (buffer) <- network B rx
                               at EOP    twin filter    at EOP
    committed packets -> host merge -> host rx
    APB4 -> registers, counters, interrupt -> irq_o

Ports
~~~~~

There is one clock and one asynchronous active-low reset, as in the router. Network signals are
vectors indexed by network, 0 for A and 1 for B. Characters have the router's format (see
Characters above), and every valid/ready pair follows the router's transfer rules.

==================  ====  =======  ========================================================
Port                Dir   Width    Meaning
==================  ====  =======  ========================================================
clk_i               in    1        clock, 400 MHz
rst_ni              in    1        asynchronous reset, active low, released synchronously
host_tx_char_i      in    9        character from the host
host_tx_valid_i     in    1        the host offers ``host_tx_char_i``
host_tx_ready_o     out   1        the interface takes it at the rising edge
host_rx_char_o      out   9        character to the host
host_rx_valid_o     out   1        the interface offers ``host_rx_char_o``
host_rx_ready_i     in    1        the host takes it at the rising edge
net_tx_char_o       out   2 x 9    character to the codec of each network
net_tx_valid_o      out   2
net_tx_ready_i      in    2
net_rx_char_i       in    2 x 9    character from the codec of each network
net_rx_valid_i      in    2
net_rx_ready_o      out   2
net_link_up_i       in    2        the codec's link is running
net_link_err_i      in    2        one-cycle pulse, the codec detected a link error
apb_req_i           in    struct   as the router's
apb_rsp_o           out   struct   as the router's
irq_o               out   1        interrupt, registered
==================  ====  =======  ========================================================

Every ready and valid output is decoded from registers, so no input pin reaches one in the same
cycle. The configuration struct ``Cfg`` (type ``wwk_dn_pkg::dn_cfg_t``) holds the build
options, and ``WWK_TMR_OFF`` removes TMR as in the router.

=================  =======  ===================================================================
Field              Default  Meaning
=================  =======  ===================================================================
BufChars           1024     receive buffer of each network, in data characters, a multiple of 4
                            from 8 on
CommitDepth        4        committed packets per network that wait for the host
FilterEntries      32       tags held by the twin filter
AgeTickCycles      1024     cycles per aging tick
AgeMax             255      largest aging period in ticks, also sets the quiet time
PrescaleReset      4000     TIMEOUT_PRESCALE after reset
TimeoutReset       8        TIMEOUT_LIMIT after reset
NodeAddrReset      32       NODE_ADDR after reset
=================  =======  ===================================================================

Packets
~~~~~~~

A host packet is a destination logical address (a data byte from 32 to 254), any number of data
bytes and an end marker. Path addresses are not offered, because the two networks do not share
paths. On each network the interface sends the packet with a four-byte tag in front:

=====  ===========================================================
Byte   Content
=====  ===========================================================
0      destination, as given by the host
1      source, the node's own address (NODE_ADDR)
2, 3   sequence number, high byte first
4 on   the host's data bytes, then the host's end marker
=====  ===========================================================

The routers of both networks route by the destination, and the last router keeps the header,
so a copy arrives with its tag. The sequence number is one 16-bit counter per node. It starts at
0 after reset and steps by one, modulo 65,536, for every host packet that is sent on at least
one network. A packet is delivered to the host as it arrived, tag included, followed by EOP, so
host software sees the source and the sequence number.

Transmit
~~~~~~~~

A host packet starts with the first character after reset (once the quiet time has ended) or
after the previous packet's end marker. The transmitter takes the first character and judges
it:

* A data byte from 32 to 254 is a header. The packet goes on to the copy choice.
* Any other first character (a data byte from 0 to 31 or 255, or an end marker) makes the
  packet invalid. It is taken and dropped through its end marker, and TX_DISCARDED counts it.

The copies are chosen in the first cycle after the header's transfer in which at least one
network qualifies, from the state of that cycle. A network qualifies when its CTRL enable bit is
set, its ``net_link_up_i`` is high with no ``net_link_err_i`` pulse in that cycle, and it is
not out of service (below). A pulse counts as a link loss, as everywhere in this block. While
no network qualifies the header waits and ``host_tx_ready_o`` stays low. If the timeout (below) expires
while the header waits, the packet is taken and dropped through its end marker and counted in
TX_DISCARDED.

Each chosen network gets its copy, and SENT_A or SENT_B counts it when the copy is chosen.
NODE_ADDR and the sequence number are taken at the choice, and the sequence number steps then.
The four tag bytes are sent first, so the host is held for three cycles per packet. After the tag
the host's characters are forked: a character is taken from the host only when every copy still
active has room for it, so both networks move one character a cycle when both codecs take one.
With both links idle a header appears on ``net_tx_valid_o`` of each chosen network within 3
cycles of its transfer from the host.

Each network has a 2-character output buffer, and ``net_tx_valid_o`` and ``net_tx_char_o`` come
from its head. A network whose link goes down (``net_link_up_i`` low, or a ``net_link_err_i``
pulse) flushes its buffer at once. An active copy on it stops without an end marker, and nothing
more of that packet goes on that network. The packet continues on the other copy.

Timeout
~~~~~~~

A prescaler ticks every TIMEOUT_PRESCALE cycles (0 acts as 1). Each active copy counts the ticks
in which it blocked the host packet, meaning a character (a tag byte, a character held by the
transmitter, or one the host offers) waited for the copy and its buffer had no room. The count
restarts when the buffer takes a character. When it reaches
TIMEOUT_LIMIT (0 disables the timeout) the copy is abandoned:

* ABANDONED_A or ABANDONED_B counts it.
* The network's buffer appends EEP after what it holds, as soon as it has room.
* The network is out of service from the abandon until that EEP is taken by its codec, or until
  its link goes down. Packets started meanwhile go on the other network only, so a stuck network
  costs one timeout per stuck episode, not one per packet.
* The rest of the packet goes on the other copy. If no copy is left active, whether abandoned or
  stopped by a link loss, the rest of the host packet is taken and dropped through its end
  marker.

A header waiting for a network counts ticks in the same way and the packet is dropped when the
count reaches TIMEOUT_LIMIT. A copy whose link goes down in the cycle its count reaches the limit
stops without an abandon: it is not counted in ABANDONED and its network does not go out of
service. A copy abandoned before any of its characters left still ends with a lone EEP. The rest
of a packet dropped after its copies were chosen is not counted in TX_DISCARDED, because SENT
counted the packet already.

Quiet time
~~~~~~~~~~

After reset the transmitter takes no host character for the quiet time, which ends at the
3 x AgeMax-th aging tick after reset. Counting the clock cycle in which ``rst_ni`` is released
as the first, the aging tick is high in cycle AgeTickCycles and in every AgeTickCycles-th cycle
after it, so the first host character can be taken 3 x AgeMax x AgeTickCycles cycles after the
release.
STATUS bit 4 is set during the quiet time. It covers the longest lifetime of a filter entry (two
maximum aging periods) plus one period for a copy still in transit, so no receiver still holds a
tag of this node from before the reset when its sequence restarts at 0. The receive side works from the first cycle after reset.

Receive
~~~~~~~

Each network has its own receiver and receive buffer of BufChars data characters. A copy starts
with the first character after reset, after a link loss, or after the previous end marker. The
receiver takes characters only while ``net_link_up_i`` is high, and writes every data character
of the copy into its buffer. Its ready is registered, so a character can still transfer in the
first cycle that ``net_link_up_i`` is low. That character is dropped. The end marker is not stored. A copy starts at a boundary of four
characters in the buffer, so a copy of n data characters occupies n rounded up to a multiple of
4 characters of the buffer. When the buffer has no room for the next character of a copy,
``net_rx_ready_o`` stays low until the host merge has read enough.

A copy is judged once, when it ends:

===================================================  ================  =====================
Ending                                               Outcome           Counter
===================================================  ================  =====================
EEP, or a link loss (``net_link_up_i`` low, or a     discarded         CUT_A or CUT_B
``net_link_err_i`` pulse) before the end marker
EOP, fewer than 4 data characters                    discarded         BAD_A or BAD_B
EOP, destination (byte 0) other than NODE_ADDR       discarded         BAD_A or BAD_B
EOP, source (byte 1) outside 32 to 254               discarded         BAD_A or BAD_B
EOP, more than BufChars data characters              discarded         BAD_A or BAD_B
EOP, none of the above                               twin check        see below
===================================================  ================  =====================

A discarded copy never reaches the host. Its characters are taken at one a cycle until its end,
and its space in the buffer is reused. A copy found bad before its end (a wrong destination at
byte 0, a source out of range at byte 1, or too many characters) is taken from then on without
being stored and without waiting for room. It is still counted at its end. A lone EEP is a cut
copy, and a lone EOP a bad one. A link loss ends a copy only if at least one of its
characters was taken. An end marker taken in the cycle of a ``net_link_err_i`` pulse completes
its copy, and the loss affects only later characters.

At the EOP of a good copy the receiver asks the twin filter for a verdict on its tag (source and
sequence number). ``net_rx_ready_o`` is low from the EOP's transfer until the verdict, and also
while CommitDepth packets of that network are already committed and not yet fully read by the
host merge. A twin is dropped at once, and TWINS counts it. A first copy is committed and
becomes visible to the host merge. NODE_ADDR is compared as it stands when the destination byte
is taken.

Twin filter
~~~~~~~~~~~

The filter holds the tags of committed copies whose twin has not been seen. It has
FilterEntries entries of valid, source, sequence number, an age bit and one parity bit, and it
judges one check a cycle. When both receivers ask in the same cycle, the receiver that was not
served last (network A after reset) goes first.

* Hit: a valid entry holds the tag. The copy is a twin. It is dropped and the entry is freed,
  because no third copy exists.
* Miss: the copy is committed, and its tag is written into the entry at the insertion pointer,
  which then moves on by one, cyclically. The entries form a ring, so an entry is replaced only
  after FilterEntries later insertions. If the replaced entry was valid, EVICTIONS counts it.
* The parity bit covers valid, age, source and sequence number, and it is checked on a hit. A
  hit on an entry whose parity fails counts in PARITY_ERRORS and commits the copy, and the entry
  is written again with the copy's tag (age clear). The insertion pointer does not move. When
  two entries match, one with good parity wins: the copy is dropped as a twin, that entry is
  freed, and the entry that failed is freed and counted in PARITY_ERRORS. One upset can therefore let
  at most one duplicate through, and never drops a packet that is not a twin. An upset entry
  that is never hit again is freed by aging without being counted.

A copy asks for its check in the cycle after its EOP is taken, and a check granted in one cycle
is answered in the next, so with no other check waiting the verdict comes two cycles after the
EOP. A check sees every verdict and every aging step made before it, including an entry written,
freed or replaced in the cycle before its own verdict. Twins whose EOPs are taken in the same
or in adjacent cycles are therefore judged once each, in arbitration order. The first is
committed and the second is dropped.

Every AGE_PERIOD aging ticks the filter takes an aging step, in the cycle after the tick that
completes the period. The count of ticks restarts only at
an aging step, and a new AGE_PERIOD is used from the step after the write. Entries whose age bit is set are
freed and EXPIRIES counts them. Every other valid entry gets its age bit. An entry therefore lives
between one and two aging periods. A verdict and an aging step in the same cycle act in that
order: an entry freed by the hit is not counted as expired, and the aging step skips the entry
that the verdict writes, which starts with its age bit clear. A twin is dropped only if it is judged within one aging period
and within FilterEntries committed packets of its first copy.

An upset of the count of cycles between aging ticks, or of the filter's count of aging ticks,
moves no aging step. It is counted in DISAGREE_0, DISAGREE_1 or DISAGREE_2, as any upset of one
replica is.

Host receive
~~~~~~~~~~~~

Packets from one network reach the host in the order of their EOPs on that network. No order is
kept between packets that arrive on different networks, so packets of one source can reach the
host out of sequence when one network is slower. The host merge sends whole committed packets to
the host, one at a time: every stored character
of the packet, then EOP. The next packet is chosen in the first cycle, after the previous
packet's EOP has entered the two-character output buffer, in which that buffer has room, so
that EOP may still wait for the host. When both networks then have a committed packet waiting,
the network not served last (network A after reset) goes first. DELIVERED counts a packet when
its EOP is taken by the host. With the host port idle, the first character of a committed
packet is on
``host_rx_valid_o`` within 4 cycles of the transfer of the copy's EOP on its network. A host that
stops taking characters holds back only the receive buffers, and the networks see it only when
a buffer is full.

Rules for the integrator
~~~~~~~~~~~~~~~~~~~~~~~~

The interface delivers every packet once if the networks keep these rules:

* The skew between the two copies of a packet, and the transit time of any copy, are shorter
  than one aging period (AGE_PERIOD x AgeTickCycles cycles). Transit includes the time a copy is
  held back by the receiving interface when its host does not read, so the host must read
  within that bound.
* Three maximum aging periods (3 x AgeMax x AgeTickCycles cycles: the longest lifetime of an
  entry plus one transit) are shorter than 65,536 packets of the fastest source, so a sequence
  number cannot come round while its old tag is held. With the defaults this is 783,360 cycles,
  so the fastest source must average at least 12 cycles a packet.
* Fewer than FilterEntries packets are committed between the two copies of one packet.
* Every interface of a network is built with the same AgeMax and AgeTickCycles and runs on the
  same clock, so that every sender's quiet time covers every receiver's lifetime. BUILD shows
  both.

A twin that breaks one of these rules can be delivered a second time. After a reset of the
interface the filter is empty, so the twin of a packet delivered before the reset is delivered
again if it arrives within one aging period. Host software can recognise it by its tag.

Reset
~~~~~

While ``rst_ni`` is low every ready and valid output, PREADY and ``irq_o`` is low. A reset in
mid-traffic drops every packet inside the interface, and a copy being sent stops without an end
marker, because the codecs are reset with the interface. Registers take their reset values, the
filter is empty, and the sequence restarts at 0 after the quiet time. Register accesses and the
receive side work from the first cycle after reset.

Registers
~~~~~~~~~

The register rules of the router apply: 32-bit registers at 12-bit byte addresses
(``paddr[1:0]`` is ignored), byte lanes by PSTRB, writes to read-only registers ignored, an
unmapped address reads 0 with PSLVERR, and the APB timing of the router (performed in the setup
cycle, PREADY high in the first access cycle, outputs from flops, an access cycle with no answer
pending offers its transfer again). Counters are 16 bits, saturate at 0xFFFF and are cleared by
a write with at least one strobe set. A clear in the same cycle as an event leaves 1.

======  ==================  ============  ===========  ======================================
Offset  Name                Access        Reset        Fields
======  ==================  ============  ===========  ======================================
0x000   ID                  RO            0x57444E01   identification
0x004   CTRL                RW            0x3          bit 0 enables network A, bit 1 B
0x008   NODE_ADDR           RW            32           7:0 own logical address
0x00C   TIMEOUT_PRESCALE    RW            4000         15:0 cycles per tick, 0 acts as 1
0x010   TIMEOUT_LIMIT       RW            8            7:0 ticks, 0 disables
0x014   AGE_PERIOD          RW            AgeMax       7:0 aging ticks, a write of 0 stores 1,
                                                       above AgeMax stores AgeMax
0x018   STATUS              RO            -            bits 1:0 ``net_link_up_i``, 3:2 out of
                                                       service A and B, 4 quiet time
0x01C   BUILD               RO            -            bit 0 TMR built, 15:8 AgeMax, 31:16
                                                       AgeTickCycles
0x020   IRQ_STATUS          W1C           0            interrupt causes, see below
0x024   IRQ_ENABLE          RW            0            same bits as IRQ_STATUS
0x040   SENT_A              RO, W clears  0            copies started on network A
0x044   SENT_B              RO, W clears  0            copies started on network B
0x048   ABANDONED_A         RO, W clears  0            copies on A abandoned by the timeout
0x04C   ABANDONED_B         RO, W clears  0            the same on B
0x050   TX_DISCARDED        RO, W clears  0            host packets sent on no network
0x054   BAD_A               RO, W clears  0            bad copies received on A
0x058   BAD_B               RO, W clears  0            bad copies received on B
0x05C   CUT_A               RO, W clears  0            copies on A ended by EEP or link loss
0x060   CUT_B               RO, W clears  0            the same on B
0x064   TWINS               RO, W clears  0            copies dropped as twins
0x068   DELIVERED           RO, W clears  0            packets delivered to the host
0x06C   EVICTIONS           RO, W clears  0            filter entries replaced while valid
0x070   EXPIRIES            RO, W clears  0            filter entries freed by aging
0x074   PARITY_ERRORS       RO, W clears  0            cycles with a failed parity check
0x078   DISAGREE_0          RO, W clears  0            cycles in which replica 0 disagreed
0x07C   DISAGREE_1          RO, W clears  0            the same for replica 1
0x080   DISAGREE_2          RO, W clears  0            the same for replica 2
======  ==================  ============  ===========  ======================================

EXPIRIES adds the number of entries an aging step frees, and a clear in the cycle of an aging
step leaves the number that step freed. A write to AGE_PERIOD is used from the aging step after
it, and a write without byte lane 0 keeps the stored value. A write to TIMEOUT_PRESCALE or
TIMEOUT_LIMIT applies from the next tick. PPROT is ignored.

Interrupt causes, by bit of IRQ_STATUS: 0 replica disagreement, 1 parity error, 2 copy
abandoned, 3 host packet discarded, 4 bad copy, 5 cut copy, 6 eviction. A bit is set by its
event and stays set until it is written with one. ``irq_o`` is the registered OR of IRQ_STATUS
AND IRQ_ENABLE, so it follows an event by two cycles. An event in the same cycle as the write
that clears its bit leaves the bit set. Replica disagreements are counted one cycle after the
upset, because the pair signals of every unit are registered before they are decoded.

A register write and traffic in the same cycle: the write takes effect at the end of the setup
cycle. CTRL and NODE_ADDR are read by the transmitter at the copy choice and by the receivers at
the destination byte, so a packet already past that point is not affected. A counter write and
its event in the same cycle leave the counter at 1.

Payload EDAC controller
-----------------------

The EDAC controller (top ``wwk_edac``) owns a payload memory of 32-bit words. It keeps every
word in single-port RAM macros with seven check bits of a Hsiao SECDED code, corrects a
single-bit error on every read, reports a double-bit error, and runs a background scrubber that
reads every word in turn and writes corrected words back, so single upsets do not pile up into
double ones. The host reaches the memory through a request port and a response port, and the
registers through APB4.

.. code-block:: text

    host req -> input stage (two entries, encode) -> issue (hazards, port schedule) -> banks
                                   scrubber, write-back registers, init sweep ------^     |
    host rsp <- response buffer <- decode (syndrome, correction, merge of partial writes) <-'
    APB4 -> registers, counters, error log, injection, interrupt -> irq_o

Ports
~~~~~

There is one clock and one asynchronous active-low reset, as in the router. A transfer on the
request or response port happens at a rising edge where valid and ready are both high, and a
valid once raised stays with its payload until it is taken.

==================  ====  =======  ========================================================
Port                Dir   Width    Meaning
==================  ====  =======  ========================================================
clk_i               in    1        clock, 400 MHz
rst_ni              in    1        asynchronous reset, active low, released synchronously
req_i               in    struct   request: write, addr[15:0], wdata[31:0], strb[3:0],
                                   packed in that order
req_valid_i         in    1        the host offers ``req_i``
req_ready_o         out   1        the controller takes it at the rising edge
rsp_o               out   struct   response: rdata[31:0], corrected, error, packed in that
                                   order
rsp_valid_o         out   1        the controller offers ``rsp_o``
rsp_ready_i         in    1        the host takes it at the rising edge
apb_req_i           in    struct   as the router's
apb_rsp_o           out   struct   as the router's
irq_o               out   1        interrupt, registered
==================  ====  =======  ========================================================

The request and response structs are type parameters of the top level (``req_t`` and
``rsp_t``, defaults ``wwk_edac_pkg::edac_req_t`` and ``edac_rsp_t``). ``req_ready_o`` and
``rsp_valid_o`` are decoded from registers, and no input pin reaches an output in the same
cycle. The configuration struct ``Cfg`` (type ``wwk_edac_pkg::edac_cfg_t``) holds the build
options, and ``WWK_TMR_OFF`` removes TMR as in the router.

================  =======  ====================================================================
Field             Default  Meaning
================  =======  ====================================================================
Banks             2        RAM banks, 1, 2 or 4
BankWords         2048     words per bank, a power of two from 2 on, the depth of one
                           fakeram7_2048x39; Banks x BankWords is at most 65,536
ScrubStarve       64       cycles a write-back or scrub read waits before it goes before the
                           host, 2 to 255
ScrubPeriodReset  1024     SCRUB_PERIOD after reset, below 65,536
================  =======  ====================================================================

Requests
~~~~~~~~

``addr`` is a word address. The memory holds Banks x BankWords words (4,096 in the default
build), and the bank of a word is the low bits of its address, so consecutive words alternate
banks. A request is one of these:

=====================  ==================  ===================================================
Request                Fields used         Response
=====================  ==================  ===================================================
read                   write 0, addr       the word's data, corrected if needed
full write             write 1, strb 0xF   done, the word holds the new data with no error
partial write          write 1, strb       done, the strobed bytes replaced and the rest kept;
                       not 0xF             a read-modify-write of the word
address past memory    any                 error set, no access, nothing counted or logged
=====================  ==================  ===================================================

A partial write with ``strb`` 0 rewrites the word with its own corrected data. ``wdata`` and
``strb`` of a read are ignored. A request to an address past the memory uses no bank port. It
issues in the first cycle in which it is the oldest request and a response entry is free, and
its response is written into the response buffer at edge n+2 when no earlier request waits.
Every request gets exactly one response, and responses leave in request order. ``rdata`` is 0 in the response of a write and of an address past the memory.

Timing
~~~~~~

The request port has room for two requests, so ``req_ready_o`` falls one cycle after the
requests stop leaving. Call the rising edge at which a request is taken edge n. The request
issues to its bank's port in the next cycle, the bank answers, and the response is decoded and
written into the response buffer at edge n+2, so ``rsp_valid_o`` is high after edge n+2 and the
response can be taken at edge n+3 at the earliest. A partial write reads its word in the same
way and writes the merged word in the cycle that ends at edge n+3, a port cycle reserved for it
when it issued. The response buffer has four entries, and a request issues only when an entry
is free for its response. An entry is free from the cycle after the edge at which its response
is taken. A host that holds ``rsp_ready_i`` low stops the request port after four responses and
nothing else waits.

A request issues in the first cycle in which it is the oldest request waiting and none of
these holds:

* every response buffer entry is taken or promised to an issued request;
* the port of its bank is reserved for the write of a partial write;
* its word has a partial write that issued in the previous cycle;
* a starving write-back or a starving scrub read of its bank waits (see Port schedule).

The init sweep stops the request port from taking requests, but a request already taken still
issues by these rules (see Init sweep).

With the response port ready this gives the following figures, which the tests measure:

* Full-word reads and writes are taken at one a cycle on every bank and across banks, with the
  scrubber off and no write-back waiting. A write-back that starves behind such traffic costs
  the host one cycle.
* A read's response is ready to be taken at edge n+3 when no partial write to its bank is in
  flight, no starving write-back or scrub read of its bank waits, and no earlier request is
  still waiting.
* A request waits at most four cycles once it is the oldest: two for a partial write that
  issued just before it to its bank, and one each for a starving write-back and a starving scrub
  read of its bank. Its response can then be taken at edge n+7, plus the waits of the requests
  ahead of it.
* Partial writes to different words are taken at one every two cycles in one bank, and at two
  every three cycles when they alternate between banks. A request to the word of a partial
  write issued just before it waits two cycles.

Errors
~~~~~~

Each word is stored as 39 bits: bits 31:0 hold the data and bits 38:32 the check bits, of
which a fixed subset is stored inverted. A syndrome is a single-bit error only when it equals a
column of the check matrix, and every other non-zero syndrome is uncorrectable. The inverted
subset is chosen so that a word of all zeros and a word of all ones, as a macro that lost its
content or a stuck bus would give, both read as uncorrectable. The check matrix and the
inverted subset are given in the design notes (Payload EDAC controller, SECDED code).

=================================  ====================  =======================  ==============================
Found by                           Response              Memory                   Report
=================================  ====================  =======================  ==============================
read, single-bit error             corrected data,       written back if          CORRECTED_HOST, log,
                                   corrected set         CTRL.WB_EN (below)       IRQ bit 2
read, double-bit error             data bits as stored,  unchanged                UNCORRECTABLE, log, IRQ bit 3
                                   error set
partial write, single-bit error    corrected set         merged word written      CORRECTED_HOST
partial write, double-bit error    error set             unchanged, still         UNCORRECTABLE, log, IRQ bit 3
                                                         uncorrectable
full write                         done                  new word, error cleared  none
scrub read, single-bit error       none                  written back             CORRECTED_SCRUB
scrub read, double-bit error       none                  unchanged                UNCORRECTABLE, log, IRQ bit 3
=================================  ====================  =======================  ==============================

The log (ERROR_LOG) keeps the first logged error since it was last cleared: its word address,
whether a scrub read or the host found it, whether it was a double-bit error, and whether a
partial write found it. Later errors are only counted. When a host access and a scrub read find
logged errors in the same cycle and the log is empty, the host access is logged.

The write data of a request is encoded as it enters the controller, and words wait for their
write in encoded form, so an upset of held write data becomes a single-bit error of the stored
word that a later read corrects. A partial write checks and corrects its held new bytes with
their own check bits before it merges them. A single-bit error found there is corrected and
counted in PARITY_ERRORS. A double-bit error there fails the partial write as an uncorrectable
old word does (error set, nothing written), and counts in PARITY_ERRORS only. Errors of held
write data set IRQ bit 1 only and are never logged, and the ``corrected`` bit of a response
reports the stored word only.

Write-back
~~~~~~~~~~

Each bank has one write-back register. A single-bit error found by a read with CTRL.WB_EN set,
or by a scrub read, loads the register of its bank with the corrected word, and the word is
written in a later free cycle of its bank's port, counted in WB_WRITTEN.

* A write-back is dropped and counted in WB_CANCELLED when a host write, full or partial, to the
  same word issues after the read that found the error and before the write-back is written.
  A write-back therefore never overwrites newer data.
* A correction of a word whose write-back is already waiting is dropped without a count.
* A correction of a word while the register holds another word is dropped and counted in
  WB_SKIPPED. The word stays correctable and the next sweep repairs it.
* A correction is judged in its decode cycle, in this order: the same word as the waiting
  write-back is dropped without a count (also when that write-back is written in this cycle), a
  register that still holds another word at the end of the cycle skips it, and a host write to
  its word that issues in this cycle cancels it. A register that is written or cancelled in this
  cycle is free for the correction.
* A read of a word whose write-back waits reads the stored word again and corrects it again,
  with the same answer.
* A host write to the word that issues in the decode cycle of the read, before the register is
  loaded, counts in WB_CANCELLED as well.
* A partial write loads no write-back, because its merged word repairs the word.

Port schedule
~~~~~~~~~~~~~

Each bank's port makes one access a cycle. When several users want one port, the first in this
list takes it:

#. the write of a partial write, in the cycle reserved when it issued;
#. the init sweep;
#. a starving write-back;
#. a starving scrub read;
#. the oldest host request;
#. a write-back;
#. a scrub read.

A write-back or scrub read starves after it has waited ScrubStarve cycles. Reserved writes
still go first, and at most two cycles in a row of one bank are reserved, so a starving
write-back takes its port within three cycles, and a starving scrub read within four when a
starving write-back of its bank goes first. A write-back loaded at edge L is therefore written
at edge L + ScrubStarve + 3 at the latest, and a scrub read raised at edge R issues in the cycle
that ends at edge R + ScrubStarve + 4 at the latest, while the init sweep is not started. A scrub
read also waits, as a host request does, while its word has a partial write that issued in the
previous cycle, and a starving scrub read holds the host requests of its bank back also in such
a cycle.

Scrubber
~~~~~~~~

The scrubber runs while CTRL.SCRUB_EN is set, SCRUB_PERIOD is not 0 and the init sweep does not
run. It raises one read request every SCRUB_PERIOD cycles, for the word at SCRUB_POSITION, the
first after a start at the end of its SCRUB_PERIOD-th cycle of running, and a request that still
waits when the next one is due is not doubled. SCRUB_POSITION steps when the read issues and
walks every word of every bank in address order. SWEEPS counts the
issued reads of the last word. A full sweep takes Banks x BankWords x SCRUB_PERIOD cycles when
the host leaves room.

A write to SCRUB_PERIOD is seen by the scrubber from the cycle after its APB setup cycle. When
the cycles counted since the last request already reach the new period, the request is raised at
the end of that cycle, so the read can issue two cycles after the setup cycle. Stopping the
scrubber (SCRUB_EN cleared or SCRUB_PERIOD 0) withdraws a waiting request and restarts the count,
and SCRUB_POSITION is kept. A scrub read already issued completes.

Init sweep
~~~~~~~~~~

The init sweep writes the all-zero data word with its check bits into every word, all banks
in parallel, one word of each bank a cycle, so it takes BankWords cycles. It runs after every
reset, and again when software writes 1 to CTRL.INIT_START. STATUS.INIT_BUSY is high from the
start until the last word is written, and meanwhile the request port is not ready and the
scrubber is stopped. When the sweep ends, IRQ bit 4 is set and the request port is ready again
in the next cycle.

A start by software in mid-traffic goes as follows:

* The write is performed in its APB setup cycle, and INIT_BUSY is high from the next cycle. A
  request taken at or before the end of that cycle is served from the memory before the sweep.
  ``req_ready_o`` is low from the next cycle.
* The scrubber's waiting request is withdrawn. Write-backs are no longer written, and they
  neither starve nor hold a host request back. Corrections found during the drain are loaded,
  skipped or dropped by the usual rules.
* Requests already taken issue as usual, and scrub reads already issued complete. Call d the
  first cycle after the APB setup cycle in which no request waits to issue, no access or scrub
  read is in its decode cycle and no reserved write of a partial write is pending (a reserved
  write is pending up to and including the cycle that writes it). At edge d + 1 every write-back
  register is emptied, each counted in WB_CANCELLED, and word 0 of every bank is written. Word
  i is written at edge d + 1 + i, and INIT_BUSY falls at edge d + BankWords. A host that holds
  ``rsp_ready_i`` low can delay d, because a request issues only with a free response entry.
* Responses wait in the response buffer as usual.

A write of INIT_START while INIT_BUSY is set has no effect, also during the drain before d. The sweep keeps SCRUB_POSITION,
the counters and the log. After it every word reads as 0 with no error. Each bank's words are
written in address order, one a cycle. After reset, word i of every bank is written at rising
edge r + i, where r is the first rising edge at which ``rst_ni`` is high. INIT_BUSY falls at
edge r + BankWords - 1, and the first request can be taken at edge r + BankWords.

Error injection
~~~~~~~~~~~~~~~

INJECT_DATA and INJECT_CHECK hold flip masks of the 32 data bits and the 7 stored check bits,
and INJECT_ARM arms them. The first host write, full or partial, taken while armed is marked and
clears the arm at the same edge, so exactly one word is hit and it is the word of that write.
The marked write's stored word is XORed with {INJECT_CHECK, INJECT_DATA} as it is written: the
encoded new data of a full write, the merged word of a partial write. A partial write that fails
writes nothing, and its injection is spent. The masks are read when the word is written, so they
must not be changed between arming and the marked write's response. A request taken in the
APB setup cycle that arms is not marked. Reads and writes to an address past the memory are
never marked, and they leave the arm set.

Concurrent requests
~~~~~~~~~~~~~~~~~~~

* A host access and a scrub read of the same word are ordered by the cycle in which each
  issues. A scrub read that issues before a host write finds the old word, and a write-back it
  loads is dropped by the host write.
* A write-back and a host write of the same word: a host write that issues after the read that
  found the error, while the write-back still waits, cancels it. A write-back that was written
  before the host write issued is overwritten by it.
* The init sweep and traffic: as in Init sweep above.
* An APB clear (ERROR_LOG, IRQ_STATUS, a counter) in the cycle of an event: the clear goes first,
  so the event is logged, its bit stays set and the counter holds the event's count.
* SCRUB_PERIOD written mid-sweep: as in Scrubber above. The sweep goes on from SCRUB_POSITION.
* INJECT_ARM written and a host write taken in the same cycle: the write is not marked. A write
  of 0 or 1 to INJECT_ARM in the cycle a marked write is taken leaves the write marked and the
  arm cleared.

Reset
~~~~~

While ``rst_ni`` is low ``req_ready_o``, ``rsp_valid_o``, PREADY and ``irq_o`` are low. A reset
drops every request taken and every response not yet given, and their responses are never
given. The registers, counters, log, scrub position and write-back registers take their reset
values. The macros keep their words, but the init sweep that follows overwrites them. Register
accesses work from the first cycle after reset (an access cycle with no transfer set up is taken
as a setup cycle, as in the router), and the request port from the end of the init sweep.

Registers
~~~~~~~~~

The register rules of the router apply, as in the dual-network interface: 32-bit registers at
12-bit byte addresses (``paddr[1:0]`` is ignored), byte lanes by PSTRB, writes to read-only
registers ignored, an unmapped address reads 0 with PSLVERR, and the APB timing of the router.
Counters are 16 bits, saturate at 0xFFFF and are cleared by a write with at least one strobe set.
A clear in the same cycle as an event leaves the event's count.

======  ==================  ============  ===========  ==========================================
Offset  Name                Access        Reset        Fields
======  ==================  ============  ===========  ==========================================
0x000   ID                  RO            0x57454301   identification
0x004   CTRL                RW            0x3          bit 0 SCRUB_EN, bit 1 WB_EN, bit 8
                                                       INIT_START (write 1 starts, reads 0)
0x008   STATUS              RO            -            bit 0 INIT_BUSY, bit 1 log valid, bits
                                                       7:4 write-back waiting, one per bank
0x00C   BUILD               RO            -            7:0 Banks, 15:8 log2 BankWords, 23:16
                                                       ScrubStarve, bit 24 TMR built
0x010   SCRUB_PERIOD        RW            1024         15:0 cycles between scrub reads, 0 stops
0x014   SCRUB_POSITION      RO            0            15:0 word address of the next scrub read
0x018   ERROR_LOG           RO, W1C       0            15:0 word address, 16 double-bit error, 17
                                                       found by the scrubber, 18 found by a
                                                       partial write, 31 valid. Writing 1 to
                                                       bit 31 clears the log, other bits are
                                                       read-only
0x01C   INJECT_DATA         RW            0            31:0 data flip mask
0x020   INJECT_CHECK        RW            0            6:0 check flip mask
0x024   INJECT_ARM          RW            0            bit 0 armed, write 1 arms, write 0 disarms
0x028   IRQ_STATUS          W1C           0            interrupt causes, see below
0x02C   IRQ_ENABLE          RW            0            same bits as IRQ_STATUS
0x040   SWEEPS              RO, W clears  0            finished scrub sweeps
0x044   CORRECTED_HOST      RO, W clears  0            single-bit errors found by host accesses
0x048   CORRECTED_SCRUB     RO, W clears  0            single-bit errors found by scrub reads
0x04C   UNCORRECTABLE       RO, W clears  0            double-bit errors found by any read
0x050   WB_WRITTEN          RO, W clears  0            write-backs written
0x054   WB_SKIPPED          RO, W clears  0            corrections not written back, register full
0x058   WB_CANCELLED        RO, W clears  0            write-backs dropped by a host write or the
                                                       init sweep
0x05C   PARITY_ERRORS       RO, W clears  0            cycles with a failed check of a protected
                                                       register or of held write data
0x060   DISAGREE_0          RO, W clears  0            cycles in which replica 0 disagreed
0x064   DISAGREE_1          RO, W clears  0            the same for replica 1
0x068   DISAGREE_2          RO, W clears  0            the same for replica 2
======  ==================  ============  ===========  ==========================================

CTRL and SCRUB_PERIOD each carry one parity bit in the TMR build. An upset of either is counted
once in PARITY_ERRORS, sets IRQ_STATUS bit 1, and the register takes its reset value at the next
edge. A register write in the same cycle then loads the bits of its strobed byte lanes, and the
other bits keep the reset value. The build without TMR has no such check.

Counters that can step by more than one in a cycle (UNCORRECTABLE, WB_WRITTEN, WB_SKIPPED,
WB_CANCELLED) add the number of events of that cycle. Interrupt causes, by bit of IRQ_STATUS:
0 replica disagreement, 1 parity error (also an error of held write data), 2 single-bit error
found by a host read, 3 double-bit error in a stored word found by a host read, a partial
write or a scrub read, 4 init sweep done. A bit is set by its event and stays set
until it is written with one. ``irq_o`` is the registered OR of IRQ_STATUS AND IRQ_ENABLE, so
it follows an event by two cycles. The event of an error is the decode cycle of the read, the
cycle before its response is valid. Replica disagreements are counted one cycle after the
upset. CTRL.WB_EN is read in the decode cycle of each read, and CTRL.SCRUB_EN from the cycle
after its write. PPROT is ignored.
