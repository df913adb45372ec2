Microarchitecture
=================

Each instance of the block is a ``dfc_core``, a pipeline of units in which
every table is read and written in a fixed cycle after a header's
acceptance. The behaviour seen at the block's own ports is specified in
:doc:`interface`. Widths, field offsets and codes named here are defined
once in ``rtl/include/dfc_defs.vh``.

Pipeline
--------

``dfc_top`` holds the receive instance (four stages, 1,024 wildcard rules,
1,024 buckets per exact table) and the transmit instance (one stage, 512
rules, 512 buckets). Both are ``dfc_core``. A header travels through the
units below with one header or one update slot per cycle. No unit stalls.

=============  ==================================  ================
Unit           Job                                 Latency (cycles)
=============  ==================================  ================
dfc_ingress    capture, header queues, slot issue  1
dfc_parser     header vector                       12
dfc_compress   class codes                         3
dfc_stage      keybuild, exact, wcam, resolve      10 per stage
post section   RSS, meters, counter issue          7
dfc_result     result record                       1
=============  ==================================  ================

L is 24 + 10 x stages, so 64 for receive and 34 for transmit. Cycle 0 is the
acceptance cycle, in which the ingress picks the header from its queue. The
ingress output register holds it in cycle 1, the parser output in cycle 13,
the compress output in cycle 16, stage *s* output in cycle 26 + 10 *s*, and
``m_res`` in cycle L.

Every pipeline register carries ``valid`` (a header is present) and ``upd``
(the update slot is passing). The two are never set together. The ingress
sets ``upd`` when the slot position of the acceptance cycle is 15 or 31. A
unit that owns a table takes the update engine's request in the cycle the
``upd`` marker sits at its input, and performs the access when the marker
reaches its RAM. No header occupies that pipeline position, so lookups and
updates never contend for a port.

Header state between units
--------------------------

``meta`` (``DFC_META_W`` bits) travels with every header. The ingress fills
port, epoch, sequence number, timestamp, frame error, ended-in-window and the
captured byte count. The parser fills the length and ``len_est``.

``hv`` is the 160-byte header vector (``DFC_HV_W`` bits, byte *i* at
``hv[8*i +: 8]``, fields in network byte order). It has an outer layer block
at byte 0 and an inner layer block at byte 72, each laid out by the
``DFC_L_*`` offsets, followed by the tunnel type (one byte at 144, with bytes 145 to 147 zero),
the tunnel ID, the parse flags and the frame length. An IPv4 address fills the last four bytes of its 16-byte field.
Fields of a header that is absent, or that the parse error rule clears, are 0.
Without a tunnel, the outer block holds the only headers and the inner block
is 0.

``cls`` is the 16-byte class-code vector (``DFC_CLS_*``), one table or range
field per byte, zero-extended. The IPv4 and IPv6 address tables and the port
range comparators look at the innermost header (the inner block when a tunnel
was parsed, else the outer one). The EtherType, protocol and DSCP tables come
in outer and inner pairs. The tunnel tables look at the tunnel ID and at the
outer destination address of a tunnelled frame.

``ls`` (``DFC_LS_W`` bits) is the lookup state merged by the stages: active,
target stage and group, fate and queue, mark, meter, edit index, and one
counter slot per bank. The core builds it at the compress output with active
set unless the frame error flag is set, target stage 0 and the port's start
group.

The exact key space is ``hv`` followed by ``cls`` (176 bytes). The wildcard
nibble selectors index the 32-byte short field vector (``DFC_SFV_*``): the
class codes, then the innermost L4 ports, TCP flags, ICMP type and code, L4
type and L3 info, the parse flags, the tunnel type, and the outer destination
port, L4 type and L3 info.

Unit ports
----------

Clock ``clk`` and synchronous active-high ``rst`` go to every unit. Buses are
named after the ``DFC_`` width macros.

dfc_core
~~~~~~~~

``dfc_core`` passes the instance's reset to every unit unchanged. The
port-facing units (``dfc_ingress``, ``dfc_regs``, ``dfc_result`` and the
command front end of ``dfc_update``) use it as it is, and every unit behind
them registers its own copy. A copy clears its unit one or two cycles after
the port, so each port-facing unit ignores what a unit behind it sends while
``rst`` is high and for ``DFC_RST_TAIL`` cycles after it falls
(``dfc_reset_tail``). The ingress events and the tap capture are not
delayed, so a frame that starts in the first cycle after the reset is
counted and captured.

``time_ns`` passes one register (``time_reg``, no reset) at the core's
boundary, and every user takes that register: the timestamp and the commit
compare of the ingress, and the time input of ``dfc_cntmtr``. The taps have
no register in front of the capture flops.

``stash_stage`` carries the ``stash_count`` of stage *s* in bits [8s+4:8s]
to ``dfc_regs``, with zeros for the stages the instance lacks.

dfc_ingress
~~~~~~~~~~~

=====================================  ===  ================================================
Port                                   Dir  Use
=====================================  ===  ================================================
por                                    in   power-on reset of the frame trackers
time_ns[63:0]                          in   time bus, from ``time_reg``
s_port0_* , s_port1_*                  in   taps (tvalid, tdata, tkeep, tlast, tuser)
commit_valid, commit_time[63:0]        in   arm a commit (pulse)
commit_switch                          out  new epoch became active (pulse)
active_epoch                           out  epoch given to headers outside an armed commit
hdr_valid, hdr_upd                     out  issue register
hdr_data[1023:0]                       out  captured bytes, first byte on the wire at [7:0]
hdr_meta[DFC_META_W-1:0]               out  header metadata
ev_started[1:0] ... ev_frame_err[1:0]  out  statistic pulses per port
end_valid[1:0]                         out  a frame that owes an end report ended (pulse)
end_len0[13:0], end_len1[13:0]         out  true length of that frame
=====================================  ===  ================================================

The slot position counter is 0 in the first cycle after ``rst`` falls. The
frame trackers are cleared by ``por`` only and follow the taps through
``rst``. A commit request from the update engine is ignored while
``rst`` is high and for ``DFC_RST_TAIL`` cycles after it.

A window beat that is not the frame's last and has a ``tkeep`` bit clear sets
the header's frame error flag, in the same way as ``tuser``.

Each tap capture counts the kept bytes of every beat of its frame, saturated
at 16,383. The count of a beat is registered and added to the frame's length
in the next cycle. The taps arrive 800 ps into the cycle, and with the add
in front of the length register the path had 285 ps to spare, less than a
tenth of the period. A header that is pushed into its queue and whose frame
goes on past the window (``meta`` ended-in-window clear) makes the frame owe
an end report. Two cycles after the frame's ``tlast`` beat, ``end_valid``
pulses for that port with the count in ``end_len``. A reset clears the debt,
so a frame whose ``tlast`` comes in or after the cycle before a reset reports
nothing. Refused headers and frames that end in the window owe nothing, and a
header with the error flag owes a report like any other.

dfc_parser
~~~~~~~~~~

Inputs ``in_valid``, ``in_upd``, ``in_data[1023:0]``, ``in_meta``, and the
tunnel ports ``vxlan_port``, ``geneve_port``, ``gtpu_port`` from the
registers. Outputs ``out_valid``, ``out_upd``, ``out_hv``, ``out_meta``
twelve cycles later. It owns no table.

The parser's reset copy (``rst_unit``, depth 1) clears the ``valid`` and
``upd`` of every step. The parser is one register behind the ingress issue
register, so the copy must stay at depth 1. Because the issue register is
cleared by the port reset, nothing arrives in the first cycle after it, while
the copy is still high. The parser checker asserts this.

dfc_compress
~~~~~~~~~~~~

Inputs ``in_valid``, ``in_upd``, ``in_hv``, ``in_meta``. Outputs
``out_valid``, ``out_upd``, ``out_hv``, ``out_cls``, ``out_meta`` three cycles
later. It has an update port (target ``DFC_TGT_COMPRESS``, stage ignored) and
a visibility query port.

The compress reset copy (``rst_unit``, depth 1) clears the pipeline ``valid``
and ``upd``, the carried update request, the query register and the
visibility bits of every LPM and range entry. These are under 1,000 flops,
so the tables take no group copy. The unit is 13 registers behind the
ingress on the lookup path and 4 behind the command slice on the update bus
(decode queue, sequencer state, bus register and the compress hop). The
checker holds both offsets as parameters.

dfc_stage and its units
~~~~~~~~~~~~~~~~~~~~~~~

``dfc_stage`` (parameters ``STAGE``, ``NUM_STAGES``, ``WC_RULES``,
``EX_BUCKETS``) takes ``in_valid``, ``in_upd``, ``in_meta``, ``in_hv``,
``in_cls``, ``in_ls`` and gives the same set ten cycles later, with ``ls``
merged. Its parameters ``WC_ROWS`` (rows of a segment tile) and ``GROUPS``
(key build profiles per epoch) keep ``DFC_WC_ROWS`` and ``DFC_GROUPS`` in
the design. Only reduced layout runs set them lower, and the tables then no
longer classify as specified. A header looks up in this stage when it is
valid, ``ls`` is active and ``ls`` names this stage. Otherwise the stage
passes it through unchanged.

====================  ======================================  ============================
Unit                  In (stage cycle)                        Out (stage cycle)
====================  ======================================  ============================
dfc_keybuild          lookup, upd, epoch, group, hv, cls (0)  ex_key, ex_en, wc_key (2)
dfc_exact             lookup and ex_en, upd, epoch, key (2)   ex_hit, ex_action (7)
dfc_wcam              lookup, upd, epoch, wc_key (2)          wc_hit, wc_index (6)
                      upd_early (1)
dfc_resolve           lookup, upd, epoch, group, wc, ls (6)   ls merged (10)
                      ex_hit, ex_action (7)
====================  ======================================  ============================

``dfc_resolve`` registers the exact result in its first cycle, beside the
action RAM read, and picks the action in the next one.

``wc_index`` is the physical rule index (physical segment times 64 plus the
rule within it). ``dfc_wcam`` searches logical segment positions 0 to
``WC_RULES``/64 - 1, each mapped to a physical segment through the header
epoch's copy of the segment map. The spare positions at the end of the map
are not searched.

Every signal between the segment columns and the rest of the stage starts and
ends at a flop. The tiles are read in stage cycle 2, and each segment
registers its lowest match for cycle 4. The wcam registers the hit and rule
of every segment once more in flops beside the segment pins
(``seg_hit_rx_reg``, ``seg_rule_rx_reg``), and the map select and the
position encoder work on these in cycle 5. On the way in, the key and the
lookup come from the keybuild output registers, the row write from the copy
beside each group of six segments, and the visibility of the header's epoch
from ``vis_view_reg``. That register is loaded from the next state of the
visibility registers, so a header sees exactly the bits that they hold in its
cycle 3.

A header reads its epoch's segment map in cycle 3 and carries it to the
select in cycle 5. A swap in the update slot right behind the header lands
at the end of cycle 3, so the header never sees it, while a swap in the slot
ahead of it is already in the map.

Each unit of the stage registers the port reset once (``rst_unit``, depth 1),
and the stage's own carry pipes take a copy of their own (``rst_glue``). The
pipeline ``valid`` and ``upd`` bits, the wcam's applied update and segment
maps, the resolve defaults and the exact stash are cleared from these copies.
The large table state takes a second copy of depth 1 from its unit's copy.

==============  ===================  ======================================================
Unit            Second copy          State it clears
==============  ===================  ======================================================
dfc_keybuild    ``rst_profiles[e]``  the 16 profiles of epoch copy *e* (12,208 flops)
dfc_exact       ``rst_table[t]``     the visibility of table *t* (8,192 flops on receive)
dfc_wcam        ``rst_group[g]``     the visibility of the six segments of group *g*
==============  ===================  ======================================================

The stage input is 16 registers behind the port reset on the lookup path (the
ingress issue register, the parser and compress), plus ten for each stage
ahead of it, and the stage units are 4 behind it on the update bus (decode
queue, sequencer state, bus register and the stage hop). Every copy is
therefore clear before the first header or request reaches its unit. The
checkers of keybuild, exact, wcam, resolve and the stage hold these offsets
as parameters and check each copy against the port reset.

dfc_update
~~~~~~~~~~

Owns ``s_cmd``, ``m_cpl``, the commit handshake with the ingress
(``commit_valid``, ``commit_time``, ``commit_switch``, ``active_epoch``), the
view copy (``view_copy`` pulse with ``view_copy_epoch``, the new active epoch),
the update bus master, the visibility query master and the statistic pulses
``ev_cmd_done``, ``ev_cmd_err[6:0]`` (one bit per error status 1 to 7),
``ev_commit`` and ``ev_ex_refused``.

The command input slice and the completion FIFO (four entries of 240 bits)
form the front end and run on the port reset. The decoder, the sequencer,
the exact sequencer with its mover, the burst writer, the bus request
register and the statistic pulses run on a registered copy of it
(``dfc_reset_copy`` of depth ``DFC_RST_UNIT_DEPTH``), so the engine clears
one cycle after the port. While ``rst`` is high and for ``DFC_RST_TAIL``
cycles after it falls, the front end gives the decoder no beat and drops any
completion that the engine pushes, and the statistic pulses follow the
completions that the FIFO takes. A completion pushed in those cycles belongs
to a command taken before the reset, because a beat taken in the first cycle
after the reset waits in the slice until the tail has passed. The update
checker asserts that the copy follows the port reset, that its depth is at
most the one register of the slice, and that no dropped completion belongs
to a command taken since the reset.

dfc_regs
~~~~~~~~

Owns ``s_axil``, gives ``vxlan_port``, ``geneve_port``, ``gtpu_port``,
``start_group0``, ``start_group1``, ``default_queue0``, ``default_queue1``,
``dscp_color[127:0]`` and ``irq``, and counts ``stat_evt[DFC_EV_W-1:0]``.
It takes ``stash_stage[31:0]``, the ``stash_count[4:0]`` outputs of the exact
tables (stash entries visible in either epoch), and registers them for
``STASH_STAGE``, their sum for ``STASH_USED`` and its high-water mark.

During the reset tail the events of the parser and the update engine (parse
errors, completions, commits and refused inserts) count nothing and set no
status bit, and the stash registers load 0, so a read in those cycles
returns the reset value. The ingress events count from the first cycle after
the reset.

Post section
~~~~~~~~~~~~

``dfc_rss`` and ``dfc_cntmtr`` sit side by side behind the last stage, next to
a seven-cycle delay line (``dfc_pipe``) that carries ``meta``, ``ls`` and the
parse flags. Both units take ``in_valid``, ``in_upd``, ``in_meta``, ``in_hv``
and ``in_ls`` in post cycle 0, the cycle in which the last stage gives its
output, and give their outputs in post cycle 7. Each has its own update port
and answers only its own target.

==============================  ===  =======================================================
Port                            Dir  Use
==============================  ===  =======================================================
dfc_rss out_rss_valid           out  a field of the context's tuple was hashed
dfc_rss out_rss_hash[31:0]      out  Toeplitz hash, 0 unless the header's fate is RSS
dfc_rss out_rss_queue[11:0]     out  indirection entry at hash [6:0], entry 0 when no field
                                     was hashed
dfc_cntmtr time_ns[63:0]        in   registered time bus, for the meter time of MTR_WRITE
dfc_cntmtr dscp_color[127:0]    in   DSCP color table from ``dfc_regs``
dfc_cntmtr out_color[1:0]       out  ``DFC_COLOR_*``, none without a configured meter
dfc_cntmtr out_meter_drop       out  the packet is red and its meter drops red
==============================  ===  =======================================================

The RSS unit hashes only headers whose merged fate is RSS, with the context
in ``ls`` queue bits [5:0]. It reads the key RAM in post cycle 1, hashes in
cycles 2 and 3 and reads the indirection RAM in cycle 4. An update slot
writes the hash type at the handshake, the key in cycle 1 and the indirection
word in cycle 4, so the header right behind the slot sees the write.

The counter and meter unit skips headers with the frame error flag. Every
valid counter slot in ``ls`` updates its bank, and the meter named in ``ls``
colors the header with its timestamp and length. A counter read answers on
``upd_rsp_data`` four cycles after the handshake, with packets at [63:0] and
bytes at [127:64].

MTR_WRITE writes the configuration RAM and the meter's enable flag at the
handshake, and then passes the meter pipeline as an operation that sets the
meter's time from ``time_ns`` at the time step and fills both buckets at the
token step. A header ahead of the slot has read the old RAM word and flag, and
the header right behind reads the new ones and takes the new time and tokens
through the forwarding. MTR_READ passes the same pipeline as an operation that
changes nothing. It reads the configuration RAM and the enable flag at the
handshake, and takes the meter's time at the time step and the tokens at the
token step with the forwarding of a header. It answers seven cycles after the
handshake with the whole meter in the ``DFC_MTR_RSP_*`` layout, or with zeros
when the enable flag is clear.

``dfc_cntmtr`` also takes the ingress end reports (``end_valid``,
``end_len0``, ``end_len1``). Inside it, ``dfc_len_fix`` gives each header its
length. A header that ended in the window keeps the length in ``meta``. For
any other header the unit takes the oldest end report of its port, in header
order, so the match needs no tag. Reports pass one register and then wait in
a queue per port. A header in post cycle 0 (cycle *h*) finds its report there
when the report left the ingress in cycle *h* - 2 or earlier, which is the tap
``tlast`` in cycle *h* - 4 and gives the rule *T* <= *r* - 12 of the interface
specification. The header is then counted and metered with the true length.

Otherwise the header is held. The meter colors it with the estimate in
``meta``, the counter banks skip it, and the port's held register keeps its
counter slots, meter, estimate and, seven cycles later, its color. The report
goes straight to the held register when it comes. Once both the report and
the color are in (from cycle max(*e* + 2, *h* + 8), where *e* is the report's
cycle at the unit input), the unit makes the update in the first cycle in
which the unit input carries neither a header nor an update marker, port 0
first. In that cycle every held counter slot counts a packet and the true
length, and a green or yellow packet sends a charge through the meter.

A charge is an operation of the meter pipeline like a header, with the same
forwarding. It keeps the meter's time, replaces the refill with the returned
tokens of a negative difference, and charges a positive difference to the
buckets the color names (both for green, peak for yellow). A bucket with less
than the charge is emptied, and a refund is capped at the burst size. It
gives no color.

The meter pipeline of ``dfc_meter`` reads the configuration and state RAMs in
cycle 0, steps the meter's time in cycle 2, multiplies the refills in cycles
2 to 4, steps both token buckets in cycle 6 and writes the state RAM in cycle
7, where the color leaves the unit. Every cycle can carry an operation on any
meter, also the same meter in back-to-back cycles. An operation takes the
time and tokens that the newest operation on its meter left, from the RAM or
from a later stage. The operation right ahead on the same meter is still in
its own step, so the time and the tokens each close a loop of one cycle.

The time step subtracts a cycle ahead. In cycle 1 each 16-bit piece of the
difference between the timestamp and a meter time is taken with and without a
borrow in, and the pieces are joined by their borrows. This is done for the
time from the RAM or a later stage, and for both times that the operation
right ahead can leave: the time that it found and its own timestamp. Cycle 2
then picks one of the three differences by that operation's choice. Whether
a difference lies in the skew window is also decided in cycle 1, for both
times of the operation right ahead, from the lowest piece and from whether
the upper 48 bits of the meter time equal those of the timestamp or of the
timestamp plus one. For the time from the RAM or a later stage only the two
upper compares are registered, and the lowest piece is tested in cycle 2. The
loop of the time step thus holds two selects and the keep choice, with no
subtraction and no compare. Each rate byte of a refill multiplier has its own
copy of the elapsed time, registered at the end of cycle 2 and cleared while
that byte is zero. The column sums are registered at the end of cycle 3 and
the saturated refill at the end of cycle 4.

A bucket keeps 24 fraction bits below the whole bytes, and the burst size and
the charge are whole bytes. The token step therefore splits the bucket at the
binary point. The compares with the cap and the charge, and the new whole
bytes, are 35-bit adds of the tokens' whole bytes, with the carry out of the
fraction as their carry in. The fraction and its carry are ready at the start
of cycle 6: for tokens from the RAM or a later stage they are added in cycle
5, and for tokens that the operation right ahead leaves they are added in that
operation's own token step, from its fraction and the next refill. That
operation leaves either this fraction or zero, and zero adds only the refill
with no carry. The loop of the token step thus holds one 35-bit add, the
color choice and the token select. A bucket has enough tokens exactly when
both the refilled tokens and its burst size cover the charge, so that test
does not wait for the cap compare.

The held register cannot be needed twice, because a port carries one frame at
a time. Let the held header of port *p* be accepted in cycle *t* and its frame
end in cycle *T*. No frame of port *p* starts before *T* + 1, so its queue is
empty and each port *p* lookup slot from *t* + 1 to *T* + 1 issues nothing.
These empty slots reach the unit input L - 8 cycles later, that is up to cycle
*T* + L - 7, and port *p* owns at least one position in any three consecutive
cycles. The update is therefore made at most two cycles (port 0) or five
cycles (port 1, which may lose one free cycle to port 0) after it is ready,
and before the port's next header, which cannot reach the unit before cycle
*T* + L - 6. This needs no condition on the frame rate of the taps. The bound
checkers assert that no port holds two updates and that a ready update is made
within five cycles.

The report queues hold ``(L + 1) / 3`` reports per port (20 for receive, 11
for transmit), in FIFOs of 32 and 16 entries. A report can arrive in the
cycle in which a queue of that many reports gives one up, so the FIFO needs
more entries than the bound, and a power of two keeps its pointers inside
the storage. A frame that goes past
the window has at least three beats, so the ``tlast`` cycles of one port are
at least three apart. A report is in the queue from *T* + 4 until its header
reaches the unit, at most *T* + L, because the header is completed before
*T*, accepted within nine cycles and reaches the unit L - 8 cycles later. The
checker asserts that the queue never exceeds this size. A reset empties the
queues and the held registers.

Every post unit registers the port reset once with ``dfc_reset_copy`` of
depth ``DFC_RST_UNIT_DEPTH``: ``dfc_rss``, ``dfc_pipe``, ``dfc_cntmtr`` and,
inside it, ``dfc_len_fix``, ``dfc_meter`` and each counter bank. The copy
clears the stage markers, the held registers, the report queues and the
update handshake. The written flags of each counter bank, the meter enable
flags, and the RSS hash types and written flags take a second copy from the
unit's own (``DFC_RST_GROUP_DEPTH`` from the port). These flags are read by
headers at the unit input, so no header or update marker may reach the post
section for ``DFC_RST_GROUP_DEPTH`` cycles after the port reset falls. The
pipeline ahead gives L - 8 cycles (26 in transmit), and the checkers assert
the copies, this rule and, at elaboration, that both depths stay within the
lookup and update bus offsets. Because the copy follows the port reset one
cycle late, the units still run in the first cycle of the port reset, and
their outputs and ``upd_ready`` can change once more in the cycle after it.
The port units ignore them then.

dfc_result
~~~~~~~~~~

Takes the post section's ``valid``, ``meta``, ``ls`` and parse flags, the RSS
outputs, the meter color and drop, and the default queues, and registers
``m_res``. Fate RSS takes the RSS unit's queue. A meter drop turns the fate
into drop with queue 0 and clears ``rss_v`` and the hash. A frame-error
header always has color none.

The post section's ``valid`` is ignored during the reset tail, because a
header taken before a one-cycle reset can still leave the post delay line in
the cycle after it.

Update bus
----------

``dfc_update`` drives one request bus that reaches every table unit. A
transfer happens when ``upd_valid`` and ``upd_ready`` are both high. The
engine never makes ``upd_valid`` depend on ``upd_ready``, and holds the
request until the transfer.

====================  ===  =========================================================
Signal                Dir  Use
====================  ===  =========================================================
upd_valid             m    request present
upd_target[2:0]       m    ``DFC_TGT_*``
upd_stage[1:0]        m    stage for per-stage units
upd_op[3:0]           m    ``DFC_UOP_*`` of the target
upd_addr[15:0]        m    place, by op
upd_vis_we[1:0]       m    per epoch: write that epoch's visibility bit, or choose
                           the copy written for two-copy tables
upd_vis_val[1:0]      m    per epoch: the visibility value written
upd_mask[63:0]        m    per-rule or per-bank enables, by op
upd_data[1535:0]      m    contents, by op
upd_ready             s    the addressed unit accepted in the cycle before (registered)
upd_rsp_valid         s    one-cycle pulse with the read data of a read op
upd_rsp_data[2047:0]  s    read data
====================  ===  =========================================================

Each unit drives its ready high only when the request targets it (and its
stage) and the ``upd`` marker is at its input. The wildcard memory is the
exception and takes its request one cycle ahead of its marker (see Register
hops). Responses are 0 from units not addressed. A response comes when the
marker leaves the unit. Write ops have no response. Read ops
(EX_SEARCH, EX_READ, EX_STASH_RD, CNT_READ and MTR_READ) carry zero
visibility fields and mask, and no data other than the search key and the
clear bit. A write
and the visibility change of the same op take effect together, between the
header ahead of the update slot and the header behind it.

===========  ==============  ==========================  =========================================
Target       Op              upd_addr                    upd_data and upd_mask
===========  ==============  ==========================  =========================================
compress     LPM_WRITE       table [8:5], entry [4:0]    value [127:0], prefix length [135:128],
                                                         class [143:136]; visibility applied too
compress     LPM_VIS         table [8:5], entry [4:0]    visibility only
compress     RNG_WRITE       field [4], entry [3:0]      low [15:0], high [31:16], class [39:32]
compress     RNG_VIS         field [4], entry [3:0]      visibility only
keybuild     PROF_WRITE      group [3:0]                 profile [762:0]; copies chosen by vis_we
wcam         WC_ROW          segment [8:4], row [3:0]    stride *k* row bits at [64k +: 64];
                                                         mask = rules written
wcam         WC_VIS          segment [8:4]               mask = rules; visibility applied
wcam         WC_SEGSWAP      positions [4:0] and [9:5]   swaps two map entries in the copies
                                                         chosen by vis_we
exact        EX_SEARCH       none                        key [319:0]; response as ``DFC_EXR_*``;
                                                         both bucket words are latched
exact        EX_READ         table [15], bucket [9:0]    response: bucket word [1727:0], way
                                                         visibility [1735:1728]; word latched
exact        EX_WRITE        table [15], way [14:13],    entry [431:0] merged into the latched
                             bucket [9:0]                word of that table, written whole;
                                                         visibility of the way applied
exact        EX_VIS          as EX_WRITE                 visibility only
exact        EX_STASH_WR     entry [3:0]                 entry [431:0]; visibility applied
exact        EX_STASH_VIS    entry [3:0]                 visibility only
exact        EX_STASH_RD     entry [3:0]                 response: entry [431:0], visibility
                                                         [433:432]
resolve      ACT_WRITE       rule index [10:0], a        four actions at [96b +: 96] for rules
                             multiple of 4               index + b; mask [3:0] = banks written
resolve      DEF_WRITE       group [3:0]                 action [95:0]; copies chosen by vis_we
cntmtr       CNT_READ        bank [13:12], index [11:0]  clear [0]; response: packets [63:0],
                                                         bytes [127:64]
cntmtr       MTR_WRITE       meter [9:0]                 CIR [31:0], PIR [63:32], CBS [95:64],
                                                         PBS [127:96], aware [128], drop red
                                                         [129], enable [130]
cntmtr       MTR_READ        meter [9:0]                 response: the whole meter as
                                                         ``DFC_MTR_RSP_*``
rss          RSS_KEY         context [5:0]               key [319:0] (key byte 0 at [7:0]),
                                                         hash type [327:320]
rss          RSS_TABLE       context [5:0], group of 16  16 queues of 12 bits at [191:0]
                             entries [8:6]
===========  ==============  ==========================  =========================================

Register hops
~~~~~~~~~~~~~

The bus reaches the units through register hops (``dfc_update_hop``). Each
``dfc_stage`` has its own hop at its inputs, so a stage laid out as a hard
macro has registered update pins. ``dfc_core`` has one hop for
``dfc_compress`` and one for the post section (``dfc_rss`` and
``dfc_cntmtr``). A hop registers the request fields, ``view_copy`` and
``view_copy_epoch`` on their way to the units, and the units' combined ready,
``upd_rsp_valid`` and ``upd_rsp_data`` on their way back. ``dfc_core`` ORs the
registered readies and responses of the hops into the engine's ``upd_ready``,
``upd_rsp_valid`` and ``upd_rsp_data``.

Each hop registers its own copy of the port reset (``dfc_reset_copy`` of
depth ``DFC_RST_UNIT_DEPTH``) and shows the units no request and no view
copy while that copy is high, because its registers may still hold what the
engine sent in the first cycle of the port reset. The hop checker asserts
the copy and that its depth is at most the three registers between the
command slice and the hop (the decoder's order queue, the sequencer state
and the bus request register).

Take a unit that accepts a request in cycle *a*. The engine has held the
request since cycle *a* - 1 or earlier. The table gives the cycles that
follow.

=========  ==========================================  ==========================
Cycle      Engine                                      Hops
=========  ==========================================  ==========================
*a*        holds the request                           the unit accepts
*a* + 1    sees ``upd_ready``, the transfer            request hidden
*a* + 2    ``upd_valid`` low, may load the next one    request hidden
*a* + 3    next request valid                          empty
*a* + 4                                                next request
=========  ==========================================  ==========================

The engine therefore sees every transfer exactly one cycle after the unit
accepted, and every response one cycle later than the unit gives it, which
is at the same distance from the transfer as without hops. The hop of the
accepting unit hides the request from its units from *a* + 1 until the engine
drops it, so no unit sees a request again after it was taken. The other hops
still show it in cycles *a* + 1 and *a* + 2, but no unit behind them is
addressed. A unit also cannot meet its own marker in those cycles, because
the update slots are positions 15 and 31 of the 32-cycle frame and each unit
sees its marker every 16 cycles exactly. The next request reaches the units
from cycle *a* + 4, so a request to the same unit always arrives before that
unit's next marker at *a* + 16, and a 64-rule burst still writes one row in
every update slot. Requests to different units within one 16-cycle window
may wait for the next window. The core checker asserts that a registered
ready always meets a held request and that no ready follows in the two
cycles after a transfer. The hop checker asserts that the units see no
request in the three cycles after an accept.

``dfc_wcam`` keeps a registered copy of the row write (per-segment write
enables, row, row data and rule mask) beside every group of six segments,
so the 1,536-bit row data reaches each segment from nearby flops. The write
into a segment must still happen in the update slot, the one cycle in which
its single-port tiles are not read. The wcam therefore takes the request with
``upd_early``, the marker one position ahead of its own input (stage cycle
1), and in the next cycle writes the row, applies the rule mask to the
visibility views and swaps the map entries. These changes land in the same
cycle as before the hops, between the header ahead of the update slot and
the header behind it. The engine sees the wcam's transfer in the update slot
itself, and the action write that follows a burst row (ACT_WRITE) reaches
the resolve unit three cycles after the transfer, one cycle ahead of the
resolve marker, in the same update slot.

The view copy passes the hops with the requests, so every unit copies its
views one cycle after the engine's pulse. During the commit drain only row
and action writes that leave visibility alone are in flight, and the first
request after the copy reaches the hops at least two cycles after the copy
reaches the units, so the copy keeps its place among the ops.

The fields of the LPM, range, counter, meter and RSS ops are named in
``rtl/include/dfc_defs.vh`` (``DFC_UPD_LPM_*``, ``DFC_UPD_RNG_*``,
``DFC_UPD_CNT_*``, ``DFC_UPD_MTR_*`` and ``DFC_UPD_RSS_*``), and the engine and
the target units both use these names.

The counter, meter and RSS ops do not use ``upd_vis_we`` or ``upd_stage``.
The engine issues them in command order and does not hold them for a commit
other than by that order. A CNT_READ completes with the response in
completion data [191:64]. An MTR_READ takes the fields of the meter reply
that its ``config`` bit selects into the completion (``DFC_CPL_MTR_*``), and
zeros for a meter whose reply has ``enable`` clear.

An EX_WRITE must follow an EX_SEARCH or EX_READ that latched the same bucket,
with no other exact op on that table in between. The unit checks this with an
assertion. The exact search response sets ``HIT`` for every way (ways 0 to 3
of table 0, 4 to 7 of table 1) whose stored key equals the search key,
whatever its visibility, ``HIT_VIS`` with both visibility bits of each way,
``FREE`` for ways invisible in both epochs, the two bucket indices, and the
same for the stash.

The visibility query port gives the engine the visibility bits of compress
tables and wcam segments without an update slot. ``vq_target``, ``vq_stage``
and ``vq_addr`` are registered into ``vq_vis[127:0]`` on the next cycle. For
compress, ``vq_addr`` [4] selects LPM (0) or range (1), and [3:0] the table
or field, giving entry *e*'s bits at ``[2e +: 2]``. For wcam, ``vq_addr`` is
the physical segment, and rule *r*'s bits are at ``[2r +: 2]``.

The query path has no register hop, unlike the update bus. The query
registers of the engine reach the select in front of each unit's reply
register, and the reply returns through the stage select of ``dfc_core`` to
the engine's checks, so both directions cross the core in one cycle. The
stitched timing of ``make synth`` on commit f7838bd gives no path between
units of either core less than 312.5 ps (10% of the period) to spare, so the
path was left as it is. That timing has wires by fan-out only, and the path
has not been timed in a layout of a core.

``view_copy`` pulses once per commit, when every header of the old epoch has
left. In that cycle every table copies the view of ``view_copy_epoch`` into
the other epoch's view: visibility bits, and both copies of profiles, group
defaults and segment maps.

RAM wrappers
------------

``dfc_ram_sp`` (single port, ``DEPTH``, ``WIDTH``) and ``dfc_ram_1r1w`` (one
read and one write port) read with a latency of one cycle: read data is valid
in the cycle after ``ren``. The flop form and the project's macro models
hold it until the next read, but no user relies on that. Up to 4,096 bits
they are flops. Above that ``dfc_ram_sp`` tiles the ASAP7
``fakeram7_256x256`` and ``fakeram7_256x32`` macros, and ``dfc_ram_1r1w``
tiles ``fakeram7_2048x39``. Every macro is single-port and has no write mask.

The macro form of ``dfc_ram_1r1w`` holds two copies of the array and one
live bit per word in flops, which names the copy that holds the word's latest
write. A read goes to the live copy. A write in the same cycle goes to the
other copy, and a write in a cycle with no read goes to copy 0. The write
then sets the word's live bit to the copy it wrote. So a read and a write
never meet on one macro.

The two ports behave as follows, in both forms:

* A read of the word written in the same cycle returns the value before the
  write. A read in the next cycle returns the new value.
* Two writes to one word in consecutive cycles leave the second value.
* A write with no read is kept like any other, and the next read of the
  word returns it. In the macro form it goes to copy 0.

``rst`` of ``dfc_ram_1r1w`` sets every live bit to copy 0, so after a reset a
word holds no defined value until it is written, and a word written while
``rst`` is asserted is undefined as well. The counter banks and the
meter drive ``rst`` from the reset copy of their written and enable flags, so
the live bits never leave reset after those flags, and every word that a
flag marks as written was written after the reset. The flop form ignores
``rst``. The counter banks and the meter still skip a read of the word that
their write stage writes in the same cycle, and forward the newer value.

.. list-table:: Counter and meter macros per instance, full sizes
   :header-rows: 1

   * - Array
     - Words x bits
     - Macros
   * - Counter bank (four per instance)
     - 4,096 x 128
     - 16 (2 copies, 2 rows, 4 columns)
   * - Meter state
     - 1,024 x 176
     - 10 (2 copies, 1 row of which half is used, 5 columns)
   * - Instance
     -
     - 74 (0.248 mm2 of macro area), and 17,408 live bits in flops

``dfc_ram_sp`` has no reset. Its contents are guarded by the visibility bits
and written flags of its users, and the row and copy selects of a
macro-mapped read only steer read data.

Reduced table sizes
-------------------

The size parameters of ``dfc_top`` (see the interface specification,
section Build parameters) reach the units through ``dfc_core`` and
``dfc_stage``. Ports keep the widths of the full sizes at every size, so the
update address fields and the action fields do not change. Each unit keeps
only the entries that exist and compares only those on lookup:

* ``dfc_compress`` takes ``LPM_ENTRIES`` and ``RNG_ENTRIES``. An update of an
  entry at or above the size is dropped, and the visibility query reads such
  an entry as invisible.
* ``dfc_rss`` takes ``RSS_CONTEXTS``. An update of a missing context reaches
  neither RAM and changes no hash type. A header on a missing context reads
  it as never written, so no field is hashed and the hash and queue are 0.
  At four contexts the key RAM falls under the wrappers' 4,096 bits and is
  built from flops, so ``dfc_rss`` then has more cells than at 64.
* ``dfc_cntmtr`` takes ``COUNTERS`` and ``METERS`` and passes ``COUNTERS`` to
  ``dfc_len_fix``.
* ``dfc_update`` takes every size and refuses the commands and actions that
  name a missing entry, as the interface specification gives. The units
  behind it are therefore never asked for one in normal operation.

The burst buffer of ``dfc_update`` (two banks of 64 rules of value, mask and
action, about 140,000 cells), the parser, the ingress and an exact table of
256 buckets have no size to reduce, so the transmit core holds about 635,000
cells at the smallest sizes of ``pnr/levels.txt``.
