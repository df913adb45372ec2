Interface specification
=======================

Daphnite-FC classifies the frames of two 100GbE ports in each direction
against DPDK generic-flow rules and gives one 128-bit result record per frame
header. ``dfc_top`` holds two instances of one direction core. The receive
instance has four chained lookup stages, each with 1,024 wildcard rules and
two exact tables of 1,024 buckets by four ways. The transmit instance has one
stage with 512 wildcard rules and two exact tables of 512 buckets. Each
instance has its own taps, command ring, completion port, result port,
register port and interrupt. Everything runs on one clock, ``clk``, at
320 MHz.

Field offsets and codes named here in capitals (``DFC_*``) are defined in
``rtl/include/dfc_defs.vh`` and, under the same names, in ``sw/dfc_regs.h``.

Build parameters
----------------

==========================  ========  =========
Parameter                   Receive   Transmit
==========================  ========  =========
Stages                      4         1
Wildcard rules per stage    1,024     512
Segments (64 rules each)    16 + 2    8 + 2
Exact buckets per table     1,024     512
Exact places per stage      8,192     4,096
Stash entries per stage     16        16
L (cycles)                  64        34
==========================  ========  =========

These sizes are the defaults of the parameters of ``dfc_top``, which pass
through ``dfc_core`` to the units. You can build the block with smaller
tables, for example to lay out a container at reduced size.

=================  =======  =========================================================
Parameter          Default  Meaning
=================  =======  =========================================================
``RX_WC_RULES``    1024     wildcard rules per receive stage, a multiple of 64 and
                            at least 64
``TX_WC_RULES``    512      wildcard rules of the transmit stage, a multiple of 64
                            and at least 64
``RX_EX_BUCKETS``  1024     buckets per exact table in the receive instance, a power
                            of two and at least 256
``TX_EX_BUCKETS``  512      buckets per exact table in the transmit instance, a power
                            of two and at least 256
``GROUPS``         16       group profiles per stage, a power of two and at least 2
``WC_ROWS``        16       rows of each stride tile of a wildcard segment, a
                            power of two and at least 2
``LPM_ENTRIES``    32       entries of each of the 12 prefix tables, a power of two
                            and at least 4
``RNG_ENTRIES``    16       entries of each of the 2 range tables, a power of two and
                            at least 2
``COUNTERS``       4096     counter pairs per bank (4 banks), a power of two and at
                            least 2
``METERS``         1024     meters per instance, a power of two and at least 2
``RSS_CONTEXTS``   64       RSS contexts per instance, a power of two and at least 2
=================  =======  =========================================================

No parameter may exceed its default, because the command and action fields
are sized for the defaults. A size outside these rules stops elaboration at
an instance of a module that does not exist, whose name gives the parameter
and its rule (for example
``dfc_bad_size_LPM_ENTRIES_not_power_of_two_from_4_to_32``). A command
argument or action field that names an entry at or above its table's size is
BAD_ARG, as the argument checks under `Commands`_ give for the defaults.
Below the defaults, ``GROUPS`` and ``WC_ROWS`` serve layout runs only. A
group at or above ``GROUPS`` takes the profile of its number modulo
``GROUPS``, and below 16 rows nibble values share a row, so lookups no longer
follow the rules.

Ports
-----

The prefix ``d`` stands for ``rx`` or ``tx``. Every input is sampled on the
rising edge of ``clk``.

=============================  ===  =====  ==============================================
Port                           Dir  Width  Use
=============================  ===  =====  ==============================================
clk                            in   1      clock
por                            in   1      power-on reset of the tap frame trackers
rx_rst, tx_rst                 in   1      synchronous reset of one instance
time_ns                        in   64     PTP time in nanoseconds, synchronous to clk
s_d_port0_tvalid               in   1      tap of port 0, no tready
s_d_port0_tdata                in   512    frame bytes, first byte on the wire at [7:0]
s_d_port0_tkeep                in   64     byte enables, contiguous from bit 0
s_d_port0_tlast                in   1      last beat of the frame
s_d_port0_tuser                in   1      frame error
s_d_port1_*                    in          tap of port 1, as port 0
s_d_cmd_tvalid, _tready        in   1      command ring handshake (tready is out)
s_d_cmd_tdata                  in   256    command beat
s_d_cmd_tlast                  in   1      last beat of a command
m_d_cpl_tvalid, _tready        out  1      completion handshake (tready is in)
m_d_cpl_tdata                  out  256    completion record
m_d_res_tvalid                 out  1      result valid, no ready
m_d_res_tdata                  out  128    result record
s_d_axil_*                     in          AXI4-Lite slave, 12-bit address, 32-bit data
d_irq                          out  1      level interrupt
=============================  ===  =====  ==============================================

The AXI4-Lite port has the AW, W, B, AR and R channels without the protection
signals. Every response is OKAY.

Taps
----

A tap carries whole frames with no back-pressure. A frame starts with the
first beat whose ``tvalid`` is high after the previous frame's ``tlast``, and
ends with ``tlast``. The first two beats of a frame are expected on
consecutive cycles. A gap between them delays the header by the gap.

The block captures the first 128 bytes of each frame (two beats). The header
is complete in the cycle of its second beat, or of a ``tlast`` on the first
beat. Bytes whose ``tkeep`` bit is 0 and bytes past the end of the frame read
as 0.

The block registers ``time_ns`` once, and every time it uses is the value of
the cycle before. The timestamp of a frame is ``time_ns`` in the cycle before
its first beat.

The error flag is set when a captured beat has ``tuser`` set, or when a
captured beat that is not the frame's last beat does not have all 64 ``tkeep``
bits set. A last beat may be partly kept. Beats after the window never set the
flag, and their kept bytes count toward the true length.

Each port has a header queue four deep. A header completed in cycle *c* enters
its queue in cycle *c* + 1, unless four headers of that port are waiting in
cycle *c* + 1, one accepted in that cycle included. Such a header is refused.
It gets no result, it is counted in the port's overflow statistic, and it sets
the port's overflow interrupt status bit.

The lookup pipeline runs a fixed 32-cycle slot frame. The slot position is 0
in the first cycle after the instance's reset falls and increments every cycle,
modulo 32. Positions 15 and 31 are update slots. A position *p* below 15
belongs to port *p* mod 2, and a position above 15 to port 1 - (*p* mod 2),
so each port has 15 slots per frame and never waits more than two cycles.
A waiting header is accepted in the first cycle *t* at or after *c* + 1 whose
position belongs to its port, oldest first. Its result appears on ``m_res``
in cycle *t* + L exactly. Frame start to result is therefore at most L + 4
cycles when the first two beats are consecutive and no earlier header of the
port is still waiting, which holds for frames at 100GbE line rate. Taps
driven faster than that fill the queue, and a header then waits longer.

Every frame started outside reset takes the port's 16-bit sequence number,
which then increments, whether or not its header is accepted. The first frame
after reset has sequence number 0, so the datapath can see gaps.

The true length of a frame is the number of bytes whose ``tkeep`` bit is set,
over every beat up to and including its ``tlast``, saturated at 16,383. The
block counts it for every frame, however long. The counters and meters use it
as described in `Counters and meters`_.

The estimated length of a frame is the captured byte count when the frame
ends inside the 128-byte window, and then equals the true length. Otherwise it
is the outer IPv4 total length, or the outer IPv6 payload length plus 40, plus
the L2 header length (14 bytes plus 4 per VLAN tag), saturated at 16,383. The
IP length field is used when the EtherType and the version nibble agree and
the field lies in the window. A longer frame without such a header is given
128 bytes and the result flag ``len_est``.

A frame whose error flag is set gets a result with fate drop and the flag
``frame_err``. Its header is parsed like any other, so the result keeps
``parse_err``, ``len_est`` and ``tunnel``, and a parse error is counted in
``Pn_PARSE_ERR`` and sets the port's parse error status bit. It is looked up
in no stage and updates no counter or meter.
An error flagged after the captured beats is the datapath's to act on.

Results
-------

One result record per accepted header, in acceptance order, exactly L cycles
after acceptance, with ``m_d_res_tvalid`` high for one cycle. Reserved bits are
0.

=========  =========  ===============================================================
Bits       Field      Meaning
=========  =========  ===============================================================
31:0       rss_hash   Toeplitz hash of the selected tuple, 0 unless fate is RSS
63:32      mark       mark of the merged action, 0 unless mark valid
79:64      seq        the frame's sequence number on its port
91:80      queue      queue (pass, queue, or RSS indirection), 0 for drop
93:92      fate       0 pass to the port's default queue, 1 drop, 2 queue, 3 RSS
95:94      color      meter color: 0 none, 1 green, 2 yellow, 3 red
107:96     edit       edit index of the merged action, 0 unless edit valid
108        edit_v     edit index valid
109        mark_v     mark valid
110        rss_v      RSS hash valid
111        port       0 or 1
112        frame_err  error flag set in the captured beats
113        parse_err  a header cut or malformed
114        len_est    the length was estimated as 128 bytes
115        tunnel     a tunnel header was recognised
120        epoch      the epoch the header was classified in
=========  =========  ===============================================================

Parsing
-------

The parser recognises outer Ethernet with up to two VLAN tags (TPID 0x8100 or
0x88A8, in either order), IPv4 with options, and IPv6 with up to two extension
headers (hop-by-hop, routing, destination options, fragment). A third VLAN tag
is not parsed. Its TPID is then the EtherType, the L3 info counts two tags,
and the frame has no L3 header, L4 type 0 and no parse error. The parser
extracts TCP ports and flags, UDP and SCTP ports, and ICMP and ICMPv6 type and
code. The L4 header is chosen by the IP protocol or the last next header alone
(6 TCP, 17 UDP, 132 SCTP, 1 ICMP, 58 ICMPv6), under either IP version, so IPv4
with protocol 58 gives the ICMPv6 type and code, and IPv6 with next header 1
the ICMP ones. A non-first IPv4 or IPv6 fragment ends the parse at its IPv4
header or its fragment header. It has L4 type "other", the IPv4 protocol or
the fragment header's next header as its IP protocol, and no L4 fields, and
the bytes behind it are payload, so they set no parse error and are not read
as headers. A third IPv6 extension header stops the parse with L4 type "other"
and the header's type as the protocol. Its bytes are not read, so it sets no
parse error even when the frame end or the window cuts it. An L4 header fits
when the bytes that the parser extracts lie in the captured bytes: 14 for TCP
(ports, sequence and acknowledgment numbers, offset and flags), 4 for UDP and
SCTP, and 2 for ICMP and ICMPv6. A TCP header whose first 14 bytes fit
therefore has no parse error.

Tunnels are recognised on UDP destination ports set in registers (VXLAN 4789,
GENEVE 6081 and GTP-U 2152 after reset) and on IP protocol 47 (GRE). When two
of these registers hold the same port, VXLAN is taken first, then GENEVE, then
GTP-U. VXLAN carries an inner Ethernet frame and a 24-bit VNI. GENEVE options
are skipped by the option length, and the protocol type selects an inner
Ethernet, IPv4 or IPv6 header. GRE's C, K and S bits each add a 4-byte field
(checksum, key and sequence number, in that order, as in RFC 2890), and the
inner header follows them. The key is the tunnel ID when K is set, else the
tunnel ID is 0, and the protocol type selects the inner header as for GENEVE.
GENEVE or GRE with any other protocol type is still a tunnel, with ``tunnel``
and its tunnel fields set, but it has no inner header and no parse error. GRE
in a non-first IPv4 or IPv6 fragment is not a tunnel. A GTP-U G-PDU (message
type 0xFF) gives its TEID. Its optional fields (4 bytes) are present when any
of E, S or PN is set. Extension headers follow only when E is set and the next
extension header type is not 0, and up to two of them are skipped. The inner
header is IPv4 or IPv6 by its version nibble. A third extension header stops
the parse after the GTP-U header, which keeps its tunnel fields, with no inner
header and no parse error, even when the third header is cut. A GTP-U message
of another type is not a tunnel, and only its 8-byte mandatory header is
checked against the captured bytes. A first or second GTP-U extension header
that ends past the captured bytes or has a length of 0 sets ``parse_err``, and
the GTP-U header, which fit, keeps its TEID, its tunnel type and the
``tunnel`` flag, while the inner headers read as 0. The inner L2, L3 and L4
headers are parsed as the outer ones. Where a tunnel carries IP with no
Ethernet header (GENEVE or GRE with an IP protocol type, or GTP-U), the inner
EtherType is written with the inner IP header, so it reads as 0 when that
header is cut. Tunnels are not recognised inside a tunnel.

The captured bytes are the first 128 bytes of the frame, or the whole frame
when it is shorter. The parse stops at the first header that it cannot
parse: a third IPv6 extension header, a header cut by the frame end or the
window, or a malformed header (IPv4 IHL under 5, or an IP version that does
not match the EtherType or the GTP-U inner header). A cut or malformed
header sets ``parse_err``. The fields read from headers that fit stay, and
the fields of the header where the parse stopped, and of everything behind
it, read as 0, but for the L4 type "other" of a third extension header. The
Ethernet header with its tags and EtherType is one header, so when a tag or
the EtherType is cut, the MAC addresses and the tags read as 0 as well. The
parse error is counted per port.

A first or second IPv6 extension header that is cut, outer or inner under any
tunnel, sets ``parse_err``. The IP protocol gives its type (the next header
value of the last header that fit, for example 60 or 44), but the L4 type and
the L4 fields are 0. The extension header bit of the L3 info is set only when
at least one extension header fits, so it is clear when the first one is cut.
No field of an extension header other than its length is checked, so an
extension header is never malformed. A tunnel header that is itself cut
(VXLAN, the GENEVE base header or its options, GRE with its optional fields,
or GTP-U of any message type) leaves ``tunnel`` clear and its tunnel fields 0,
although its UDP port or IP protocol matched.

The parsed fields form the header vector given under `Header vector`_.
Rules select from it by the group profiles below.

Classification
--------------

Each stage holds 16 groups. A header starts in stage 0 in its port's start
group (register ``PORTn_CFG``). In a stage, the group's profile builds a
320-bit exact key and a 96-bit wildcard key, both with the group ID in their
top four bits. An exact hit beats a wildcard hit. Among wildcard hits, the
rule at the lowest searched segment position wins, and within a segment the
lowest rule. A miss takes the group's default action, which is all zero after
reset.

The action is 96 bits and is the same in exact entries, wildcard rules and
defaults:

=======  ============  ====================================================
Bits     Field         Meaning
=======  ============  ====================================================
1:0      fate          0 none, 1 drop, 2 queue, 3 RSS
13:2     queue         queue, or the RSS context in bits 7:2 for fate RSS
14       mark_v        mark valid
46:15    mark          mark
47       jump_v        jump valid
49:48    jump_stage    target stage
53:50    jump_group    target group
54       cnt_v         counter valid
68:55    cnt           counter index, bank in bits 68:67
69       mtr_v         meter valid
79:70    mtr           meter index
80       edit_v        edit index valid
92:81    edit          edit index
95:93    reserved      ignored
=======  ============  ====================================================

The stages merge their actions into one result. A later fate other than none
replaces the fate and queue. A later valid mark, meter or edit index replaces
the earlier one. Each valid counter index is kept, one per bank. A drop ends
the lookups. Otherwise a jump sends the header to the named group in the
named later stage, and the stages in between do nothing. An action without a
jump ends the lookups. If no stage sets a fate, the fate is pass, to the
port's default queue. Only the meter of the last action that names one is
applied.

Header vector
~~~~~~~~~~~~~

The header vector holds an outer layer block at byte 0, an inner layer block
at byte 72 and the tunnel and frame fields. Multi-byte fields are stored high
byte first. The fields of an absent header and the bytes not listed are 0, so
the inner block is 0 without a tunnel.

=====  =====  =====  ====================  ===================================================
Outer  Inner  Bytes  Name                  Content
=====  =====  =====  ====================  ===================================================
0      72     6      ``DFC_L_DMAC``        destination MAC address
6      78     6      ``DFC_L_SMAC``        source MAC address
12     84     2      ``DFC_L_VLAN0``       TCI of the first VLAN tag
14     86     2      ``DFC_L_VLAN1``       TCI of the second VLAN tag
16     88     2      ``DFC_L_ETYPE``       EtherType after the tags
18     90     1      ``DFC_L_PROTO``       IPv4 protocol, or the next header field of the last
                                           IPv6 header parsed
19     91     1      ``DFC_L_TOS``         IPv4 DS field or IPv6 traffic class
20     92     1      ``DFC_L_TTL``         TTL or hop limit
21     93     1      ``DFC_L_L3INFO``      L3 info bits
22     94     2      ``DFC_L_FRAG``        IPv4 flags and fragment offset, or bytes 2 and 3 of
                                           the IPv6 fragment header
24     96     4      ``DFC_L_FLOWLABEL``   IPv6 flow label in bits 19:0
28     100    16     ``DFC_L_SRC``         source address, IPv4 in the last four bytes
44     116    16     ``DFC_L_DST``         destination address, IPv4 in the last four bytes
60     132    2      ``DFC_L_SPORT``       TCP, UDP or SCTP source port
62     134    2      ``DFC_L_DPORT``       TCP, UDP or SCTP destination port
64     136    1      ``DFC_L_TCPFLAGS``    TCP header byte 13 (CWR to FIN)
65     137    1      ``DFC_L_ICMPTYPE``    ICMP or ICMPv6 type
66     138    1      ``DFC_L_ICMPCODE``    ICMP or ICMPv6 code
67     139    1      ``DFC_L_L4TYPE``      ``DFC_L4_*``: 0 none, 1 TCP, 2 UDP, 3 SCTP, 4 ICMP,
                                           5 ICMPv6, 6 other
68     140    2      ``DFC_L_IPLEN``       IPv4 total length or IPv6 payload length
144           1      ``DFC_HV_TUN_TYPE``   ``DFC_TUN_*``: 0 none, 1 VXLAN, 2 GENEVE, 3 GRE,
                                           4 GTP-U
148           4      ``DFC_HV_TUN_ID``     VNI of VXLAN or GENEVE, GRE key, or GTP-U TEID
152           2      ``DFC_HV_PFLAGS``     parse flags
154           2      ``DFC_HV_FRAME_LEN``  estimated length of the frame
160           16     ``DFC_HV_BYTES``      class code bytes, ``DFC_CLS_*`` = *j* at 160 + *j*
=====  =====  =====  ====================  ===================================================

Parse flags 0 to 7 are bits 0 to 7 of byte 153, and flag 8 is bit 0 of byte
152.

===  ================================================  ==============================================
Bit  L3 info (``DFC_L3I_*``)                           Parse flag (``DFC_PF_*``)
===  ================================================  ==============================================
0    ``IPV4``, IPv4 header                             ``PARSE_ERR``, the result's ``parse_err``
1    ``IPV6``, IPv6 header                             ``FRAME_ERR``, the result's ``frame_err``
2    ``FRAG``, more fragments or a nonzero offset      ``LEN_EST``, the result's ``len_est``
3    ``OPTS``, IPv4 options                            ``TUNNEL``, the result's ``tunnel``
4    ``VLANS``, number of VLAN tags in bits 5:4        ``INNER_L2``, inner Ethernet header
5                                                      ``INNER_L3``, inner IP header
6    ``EXT``, at least one IPv6 extension header       ``OUTER_L4``, outer L4 header of type 1 to 5
7    ``FIRST_FRAG``, more fragments and offset 0       ``INNER_L4``, inner L4 header of type 1 to 5
8                                                      ``OUTER_L3``, outer IP header
===  ================================================  ==============================================

Exact key
~~~~~~~~~

Key byte *j* (0 to 38) is the key-space byte named by the profile's selector
*j*, ANDed with the profile's mask byte *j*. The key space is the 160-byte
header vector followed by the 16 class-code bytes. A selector of 176 or more
is refused by the command decoder. Key byte 39 holds the group ID in its top
four bits. Table 0 is indexed by CRC-32 of the key and table 1 by CRC-32C, both
as zlib computes them, over key bytes 39 down to 0. The bucket is the low 10
bits (receive) or 9 bits (transmit) of the CRC.

Wildcard key
~~~~~~~~~~~~

Key nibble *k* (0 to 22) is the nibble of the short field vector named by the
profile's nibble selector *k*, and nibble 23 is the group ID. Rule *r* matches
when, for every stride *k*, the key nibble *x* satisfies
``((x ^ value[4k+3:4k]) & mask[4k+3:4k]) == 0``. A mask bit of 1 means that
the bit is compared.

The nibble selectors index the 32-byte short field vector below. Nibble *n*
is bits 3:0 of byte *n* / 2 (rounded down) when *n* is even, and bits 7:4 when
*n* is odd. Fields are stored high byte first, so bits 3:0 of the innermost
destination port are nibble 38. The innermost header is the inner one when a
tunnel was recognised (parse flag ``TUNNEL``), and the outer one otherwise.
The class code tables below follow the same rule.

====  =====  ======================  ================================
Byte  Bytes  Name                    Field
====  =====  ======================  ================================
0     16     ``DFC_SFV_CLS``         class code byte *j* at *j*
16    2      ``DFC_SFV_SPORT``       innermost source port
18    2      ``DFC_SFV_DPORT``       innermost destination port
20    1      ``DFC_SFV_TCPFLAGS``    innermost TCP flags
21    1      ``DFC_SFV_ICMPTYPE``    innermost ICMP type
22    1      ``DFC_SFV_ICMPCODE``    innermost ICMP code
23    1      ``DFC_SFV_L4TYPE``      innermost L4 type
24    1      ``DFC_SFV_L3INFO``      innermost L3 info
25    2      ``DFC_SFV_PFLAGS``      parse flags
27    1      ``DFC_SFV_TUN_TYPE``    tunnel type
28    2      ``DFC_SFV_O_DPORT``     outer destination port
30    1      ``DFC_SFV_O_L4TYPE``    outer L4 type
31    1      ``DFC_SFV_O_L3INFO``    outer L3 info
====  =====  ======================  ================================

Class codes
~~~~~~~~~~~

Twelve longest-prefix tables of 32 entries translate raw fields to class
codes, and two fields of 16 range comparators translate L4 ports. Each code
fills the low bits of its class code byte, and bytes 14 and 15 are 0.

=====  ====  =====================  ==========================  =====  =====  =======================
Table  Byte  Name                   Field                       Width  Class  Condition
=====  ====  =====================  ==========================  =====  =====  =======================
0      0     ``DFC_CLS_O_ETYPE``    outer EtherType             16     4
1      1     ``DFC_CLS_O_PROTO``    outer IP protocol           8      4
2      2     ``DFC_CLS_O_DSCP``     outer DSCP                  6      3
3      3     ``DFC_CLS_I_ETYPE``    inner EtherType             16     4
4      4     ``DFC_CLS_I_PROTO``    inner IP protocol           8      4
5      5     ``DFC_CLS_I_DSCP``     inner DSCP                  6      3
6      6     ``DFC_CLS_V4_SRC``     IPv4 source                 32     8      innermost L3 is IPv4
7      7     ``DFC_CLS_V4_DST``     IPv4 destination            32     8      innermost L3 is IPv4
8      8     ``DFC_CLS_V6_SRC``     IPv6 source                 128    8      innermost L3 is IPv6
9      9     ``DFC_CLS_V6_DST``     IPv6 destination            128    8      innermost L3 is IPv6
10     10    ``DFC_CLS_TUN_ID``     tunnel ID                   32     6      a tunnel was recognised
11     11    ``DFC_CLS_TUN_DST``    outer destination address   128    6      a tunnel was recognised
R0     12    ``DFC_CLS_SPORT``      innermost source port       16     5
R1     13    ``DFC_CLS_DPORT``      innermost destination port  16     5
=====  ====  =====================  ==========================  =====  =====  =======================

An entry matches when it is visible in the header's epoch and the top
*prefix length* bits of the field equal those of its value. The longest match
wins, then the lowest entry. A range entry matches when it is visible and
low <= field <= high, and the lowest entry wins. A miss, or a condition that
does not hold, gives class 0. An IPv4 address in the 128-bit outer destination
field occupies the low 32 bits.

Commands
--------

The host writes commands to ``s_cmd`` as one or more 256-bit beats ending with
``tlast``. Beat 0 starts with a 64-bit header:

=====  ========  ====================================================
Bits   Field     Meaning
=====  ========  ====================================================
7:0    opcode    the command
15:8   beats     beats in the whole command
31:16  tag       returned in the completion
33:32  stage     the stage of PROFILE, DEFAULT, WC_BURST, WC_DELETE,
                 WC_SEGSWAP, EX_INSERT and EX_DELETE, ignored by every
                 other command
63:34  reserved  ignored
=====  ========  ====================================================

Every command gets exactly one completion on ``m_cpl``, in command order:

=======  ======  =====================================================
Bits     Field   Meaning
=======  ======  =====================================================
7:0      opcode  the command's opcode
15:8     status  0 OK, or an error code below
31:16    tag     the command's tag
63:32    info    by command
239:64   data    by command
255:240  zero
=======  ======  =====================================================

======  ===========  ==============================================================
Status  Name         Cause
======  ===========  ==============================================================
1       BAD_OPCODE   unknown opcode
2       BAD_BEATS    the beat count differs from the command's, or tlast is not on
                     exactly that beat
3       BAD_ARG      an argument out of range
4       VISIBLE      a write into a place visible in either epoch
5       EXISTS       an insert of a key visible in the shadow epoch
6       MISSING      a delete of something not visible in the shadow epoch
7       STASH_FULL   an insert with both buckets and the stash full
======  ===========  ==============================================================

The checks run in that order, and the first failure is reported. The block
always reads a command to its ``tlast``. A command with an error changes no
table. Commands take effect in command order, and counter, meter and RSS
commands take their update slots in command order as well. A stage argument at
or above the instance's stage count is BAD_ARG for every per-stage command.

An action in a command is BAD_ARG when its jump names a stage at or below the
command's stage or at or above the stage count, when its fate is RSS and its
queue is ``RSS_CONTEXTS`` or more (64 by default, so queue bits 11:6 set),
when its counter is valid and its index (bits 66:55) is ``COUNTERS`` or more,
when its meter is valid and its index is ``METERS`` or more, or, in the
receive instance only, when its counter bank differs from the command's stage.
The counter and meter limits are reached only below the default sizes.

=======  ===========  =====  ==========================================================
Opcode   Name         Beats  Arguments (beat 0 unless said)
=======  ===========  =====  ==========================================================
0x01     NOP          1      none
0x10     PROFILE      4      group [67:64]; beats 1 to 3 hold the profile bits [767:0]
0x11     DEFAULT      1      group [67:64], action [191:96]
0x20     LPM_WRITE    1      table [67:64], entry [76:72], prefix length [87:80],
                             class [95:88], value [223:96] right-aligned
0x21     LPM_DELETE   1      table [67:64], entry [76:72]
0x22     RNG_WRITE    1      field [64], entry [75:72], class [87:80], low [111:96],
                             high [127:112]
0x23     RNG_DELETE   1      field [64], entry [75:72]
0x30     WC_BURST     1+2N   segment [68:64], first rule [77:72], N [86:80]; beat
                             2i+1 holds rule i's value [95:0] and mask [191:96], beat
                             2i+2 its action [95:0]
0x31     WC_DELETE    1      segment [68:64], rule mask [191:128]
0x32     WC_SEGSWAP   1      position a [68:64], position b [76:72]
0x40     EX_INSERT    2      key [191:0] at [255:64]; beat 1 holds key [319:192] at
                             [127:0] and the action at [223:128]
0x41     EX_DELETE    2      as EX_INSERT, action ignored
0x50     COMMIT       1      time T [127:64]
0x60     CNT_READ     1      bank [65:64], index [83:72], clear [88]
0x61     MTR_CONFIG   2      meter [79:64], aware [80], drop red [81], enable [82];
                             beat 1 holds CIR [31:0], PIR [63:32], CBS [95:64],
                             PBS [127:96]
0x62     MTR_READ     1      meter [79:64], config [80]
0x70     RSS_KEY      3      context [69:64], hash type [79:72]; beats 1 and 2 hold
                             the 40-byte key, first key byte at beat 1 [7:0]
0x71     RSS_TABLE    2      context [69:64], first entry [78:72] (a multiple of 16);
                             beat 1 holds 16 queues of 12 bits at [191:0]
=======  ===========  =====  ==========================================================

Argument checks and effects:

PROFILE
  BAD_ARG if any byte selector is 176 or more or profile bits 767:763 are set.
  The profile layout is ``DFC_PROF_*``: 39 byte selectors of 8 bits, 312 mask
  bits, 23 nibble selectors of 6 bits and the exact-lookup enable. Writes the
  shadow copy.

DEFAULT
  Writes the shadow copy of the group's default action.

LPM_WRITE, LPM_DELETE
  BAD_ARG if the table is 12 or more or the entry is ``LPM_ENTRIES`` or more,
  and for LPM_WRITE if the prefix length exceeds the table's field width, or
  the class is 0 or does not fit the table's class width. Value bits above the
  table's field width are ignored.
  LPM_WRITE gives VISIBLE if the entry is visible in either epoch, and makes it
  visible in the shadow epoch. LPM_DELETE gives MISSING if the entry is not
  visible in the shadow epoch, and makes it invisible there.

RNG_WRITE, RNG_DELETE
  BAD_ARG if the entry is ``RNG_ENTRIES`` or more, and for RNG_WRITE if
  low > high, or the class is 0 or 32 or more. Visibility as for
  the LPM commands.

WC_BURST
  BAD_ARG if the segment is at or above the segment count, N is 0, or the
  first rule plus N exceeds 64, or an action fails its checks. VISIBLE if any
  of the N rules is visible in either epoch, and then nothing is written. The
  burst writes the rules' stride rows and actions and then makes the N rules
  visible in the shadow epoch. Completion info is 0.

WC_DELETE
  BAD_ARG on an empty mask or a segment out of range. MISSING if any masked rule
  is not visible in the shadow epoch. Makes the rules invisible in the shadow
  epoch.

WC_SEGSWAP
  BAD_ARG if a position is at or above the segment count. Swaps two entries of
  the shadow segment map. Positions 0 to (rules / 64) - 1 are searched in that
  order, and the last two positions hold spare segments that are not
  searched. Segment numbers in WC_BURST and WC_DELETE are physical segments,
  so a replacement segment is written into a spare and swapped in by one
  commit.

EX_INSERT
  EXISTS if an entry with the key is visible in the shadow epoch. The entry is
  placed in the lowest free way of the table-0 bucket, else the lowest free way
  of the table-1 bucket. A free place is invisible in both epochs. When both
  buckets are full, the cuckoo mover searches for a displacement path, and
  only if it finds none does the entry take the lowest free stash entry, else
  the insert gives STASH_FULL. The entry becomes visible in the shadow epoch.
  Info bits 1:0 give the place (0 table 0, 1 table 1, 2 stash), bits 3:2 the
  way and bits 15:4 the bucket or stash entry.

  The search is breadth-first and reads at most 64 buckets, the key's own two
  included. It lists the
  key's table-0 bucket, then its table-1 bucket. It takes the listed buckets in
  order, and for each full bucket it lists the bucket in the other table that
  each way's entry would move to, ways 0 to 3, unless that bucket is listed
  already, so no path visits a bucket twice. The first listed bucket beyond
  the key's own two that has a free way ends the search, and the path to it
  (at most eight moves) is executed from its free end. The last entry on the
  path is copied with both its visibility bits into the lowest free way of
  that bucket, each earlier entry into the way that the move after it freed,
  and the new key into the way that the first entry left.

EX_DELETE
  MISSING if no entry with the key is visible in the shadow epoch. Makes it
  invisible there. Info as for EX_INSERT.

COMMIT
  Arms a switch to the shadow epoch at time T and completes when the switch
  is done, as described under `Commits and epochs`_.

CNT_READ
  Returns the packet count in data [127:64] and the byte count in data
  [191:128] of one counter, and clears it when ``clear`` is set. BAD_ARG if
  the index is ``COUNTERS`` or more.

MTR_CONFIG
  Sets a meter's rates in bytes per nanosecond as unsigned fixed point with 24
  fraction bits, and its burst sizes in bytes. Both buckets start full, and the
  meter takes the time given in `Counters and meters`_. With ``enable`` 0 the
  meter is unconfigured and gives color none. BAD_ARG if the meter index is
  ``METERS`` or more (1,024, so any of bits 79:74 set), or if a burst size is
  0 while enabled.

MTR_READ
  Returns one meter. BAD_ARG if the meter index is ``METERS`` or more, as for
  MTR_CONFIG. With ``config`` 1 the completion holds the meter's
  configuration, and with ``config`` 0 its buckets and its time. Tokens are
  bytes with 24 fraction bits. A meter that is not enabled, including one
  never configured, reads as all zeros. The read is ordered among the headers
  and charges as described in `Counters and meters`_.

  =======  ======  ==========================================
  Bits     Config  Field
  =======  ======  ==========================================
  32       any     enable
  33       any     aware
  34       any     drop red
  95:64    1       CIR
  127:96   1       PIR
  159:128  1       CBS
  191:160  1       PBS
  119:64   0       committed tokens (56 bits)
  175:120  0       peak tokens (56 bits)
  239:176  0       the meter's time in ns
  =======  ======  ==========================================

RSS_KEY, RSS_TABLE
  Set a context's Toeplitz key, hash type (bit 0 IPv4 addresses, bit 1 IPv6
  addresses, bit 2 L4 ports, bit 3 inner headers) and indirection entries. RSS
  state is not shadowed. Headers accepted after the command's update slot,
  placed as given in `Counters and meters`_, use the new state.
  BAD_ARG if the context is ``RSS_CONTEXTS`` or more, hash type bits 7:4 are
  set, or the first entry is not a multiple of 16.

A header whose merged fate is RSS is hashed with the context named by queue
bits 5:0. The tuple is taken from the inner headers when type bit 3 is set and
a tunnel was recognised, else from the outer ones. It holds the source and
destination addresses (IPv4 when the layer is IPv4 and bit 0 is set, IPv6 when
it is IPv6 and bit 1 is set), then the source and destination ports when bit 2
is set, addresses were taken and the L4 header is TCP, UDP or SCTP. The
Toeplitz hash runs over the tuple in that order, most significant bit first,
with the key's first byte first. With an empty tuple the hash is 0 and
``rss_v`` is 0. The queue is the context's indirection entry at hash bits 6:0
(entry 0 for an empty tuple).

Groups and profiles take effect with the next commit, as every other rule
state does. RSS and meter configuration does not wait for a commit.

Commits and epochs
------------------

Rule state that a commit switches is kept per epoch. The header's epoch is
fixed at acceptance and travels with it, so a header sees one rule set in
every stage. Profiles, group defaults and segment maps have two copies.
Exact ways, stash entries, wildcard rules, LPM entries and range comparators
have one copy of their contents and one visibility bit per epoch. The epoch
that headers use outside a commit is the active epoch, and the other is the
shadow epoch. A command changes only the shadow epoch's view, and contents
are written only into places invisible in both epochs.

A COMMIT with time T arms the switch once every earlier command has completed,
and a header accepted before that keeps the active epoch whatever its
timestamp. Set T far enough ahead (a few microseconds) for the ring to reach
the commit. While it is armed, a header accepted with a timestamp at or after
T (a timestamp equal to T included) gets the shadow epoch, and an earlier one
the active epoch, whichever port it came from and whatever its slot. The
shadow epoch becomes the active one in the first cycle in which the value of
``time_ns`` in the previous cycle is at or above T and no header with a
timestamp before T is waiting or being captured on either port. If ``time_ns``
falls back below T before then, the switch waits until it is at or above T
again. After L more cycles no header of the old epoch is left. The block then
copies the new active view into the shadow view in every table in one cycle,
moves each stash entry into a free way of its buckets where one exists, and
gives the commit's completion. The move-back takes the stash entries in index
order, and places each in the lowest free way of its table-0 bucket, else of
its table-1 bucket. Each packet therefore sees all of the old rule set or all
of the new one.

A delete frees its place only at the next commit's copy. An insert retried
after a delete into a full table succeeds only after that commit, and the
stash entries displaced by the delete are moved back by it.

Commands after a COMMIT wait for its completion, with one exception. A
WC_BURST whose rules are all invisible in both epochs writes its rows and
actions while the commit waits, and makes its rules visible in the shadow
epoch after the copy. A WC_BURST some of whose rules are visible in either
epoch waits for the copy and is checked only then, so a delete, a commit and
a burst into the same rules succeed in command order whatever the timing.

A cuckoo move changes where an entry lives but not what either epoch sees.
The copy is written with its visibility bits before the place it leaves is
cleared, so a moving flow is found on every lookup.

Counters and meters
-------------------

Each instance has four banks of 4,096 counter pairs (64-bit packets, 64-bit
bytes). A header updates the counters named by the merged action, one per
bank. In the receive instance stage *s* can name only bank *s*. Counters wrap
at 2^64 and read 0 after reset.

Each such counter counts one packet and the frame's true length in bytes,
and the meter named by the merged action colors the packet. A frame that ends inside the window is counted and metered with the header, in
acceptance order. For a longer frame, let *T* be the cycle in which its
``tlast`` beat is taken and *r* the cycle in which its header's result appears
on ``m_res``:

* If *T* <= *r* - 12, the header is counted and metered with the true length,
  exactly as a frame that ends inside the window.
* Otherwise the meter colors the packet with the estimated length, and the
  result carries that color. The counter update (the packet and the true
  length, in every counter the merged action names) is held until the frame
  ends. The difference *d* = true length - estimated length is then charged
  to the buckets the packet took from: both buckets for green, the peak
  bucket for yellow, and none for red or color none. A positive *d* larger
  than a bucket's tokens empties that bucket. A negative *d* returns tokens,
  up to the bucket's burst size. The charge refills nothing and leaves the
  meter's time unchanged.

The held update and the charge are made together, as if by a header accepted
in a cycle *a* with *A* <= *a* <= *A* + 5, where *A* = max(*T* + 4, *r*) + 8 -
L. A counter read whose update slot is before *A* does not include the held
update, and one whose slot is after *A* + 5 does. A header on the same
meter accepted before *A* is colored without the charge, and one accepted
after *A* + 5 with it. In between, either can happen. A port carries one
frame at a time, so at most one update per port is held, and it is made
before the port's next header reaches the counters. No condition on the
frame rate of the taps is needed for this.

A frame whose ``tuser`` is set only on beats after the window is counted and
charged with its true length like any other frame. A reset of the instance
discards a held update and its charge. A frame whose header was accepted
before a reset and whose ``tlast`` comes after it changes no counter or meter.

The 1,024 meters are RFC 2698 two-rate three-color meters, color-blind or
color-aware. The pre-color in color-aware mode comes from the header's DSCP
through the DSCP color table, indexed by the outer DSCP. Tokens are kept in
bytes with 24 fraction bits. Each bucket is refilled by its rate times the
elapsed time since the meter's last update, with the elapsed time saturated at
2^40 - 1 ns, and is then capped at its own burst size. This equals clamping
the elapsed time to each bucket's own fill time, so a long idle period fills
both buckets and conforming traffic keeps its committed tokens. The packet is
charged its length in bytes, the true or the estimated one as above. A
timestamp behind the meter's time by up to 1,000 ns refills nothing
and keeps the meter's time. A timestamp behind by more than that refills
nothing and takes the new time, so a backward step of the PTP clock does not
stop the refill. A red packet is dropped when the meter is configured to drop
red.

Counter reads and clears, meter configurations and meter reads, and RSS key
and table writes are commands that run in an update slot. Such a command takes
the update slot that is at the counter, meter and RSS units when its request
reaches them, L - 8 cycles after the cycle *s* of that slot. The request
reaches them after the cycle in which the command's last beat is accepted and
before the command's completion, so *s* lies less than L - 8 cycles before
that acceptance and more than L - 8 cycles before the completion. Each such
command is ordered exactly between the headers accepted before and after its
slot, and a charge at a frame's end is ordered with them by its cycle *a*. A
meter configuration (MTR_CONFIG) leaves the headers before its slot with the
old configuration and buckets, and gives the headers after it the new
configuration with full buckets. It sets the meter's time to the value of
``time_ns`` in cycle *s* + L - 9. A meter read (MTR_READ) returns the meter as
the headers and charges before its slot left it. Its tokens are those after the
last charge, not refilled up to the read, and its time is the meter's time.

Registers
---------

Registers are 32 bits wide at byte offsets. Unlisted offsets, and the bits
that a register does not list, read 0 and ignore writes. Write strobes apply
per byte to RW registers and to IRQ_STATUS. One write and one read may be
outstanding, and AW and W may arrive in either order. A read returns the
registers as they are in the cycle of its AR handshake. A write takes effect
in the cycle in which BVALID rises, two cycles after the later of its AW and W
handshakes.

======  =============  ====  ========  ==============================================
Offset  Name           Kind  Reset     Fields
======  =============  ====  ========  ==============================================
0x000   ID             RO    44464310  [31:8] 0x444643 ("DFC"), [7:4] major and
                                       [3:0] minor version (1.0)
0x004   BUILD          RO              [3:0] stages, [7:4] direction (0 receive,
                                       1 transmit), [15:8] L
0x008   SIZES          RO              [15:0] wildcard rules, [31:16] exact buckets
0x010   IRQ_STATUS     W1C   0         [7:0] status bits below
0x014   IRQ_ENABLE     RW    0         [7:0] enables
0x020   VXLAN_PORT     RW    4789      [15:0]
0x024   GENEVE_PORT    RW    6081      [15:0]
0x028   GTPU_PORT      RW    2152      [15:0]
0x030   PORT0_CFG      RW    0         [3:0] start group, [27:16] default queue
0x034   PORT1_CFG      RW    0         as PORT0_CFG
0x040   DSCP_COLOR0-3  RW    0         2 bits per DSCP *d* in register *d*/16 at
                                       bits 2(*d* mod 16)+1:2(*d* mod 16):
                                       0 green, 1 yellow, 2 red, 3 green
0x100   P0_STARTED     RO    0         frames started on port 0
0x104   P0_ACCEPTED    RO    0         headers accepted
0x108   P0_OVERFLOW    RO    0         headers refused for a full queue
0x10C   P0_FRAME_ERR   RO    0         headers accepted with the error flag
0x110   P0_PARSE_ERR   RO    0         headers with a parse error
0x120   P1_*           RO    0         as 0x100 to 0x110 for port 1
0x140   CMD_DONE       RO    0         completions given
0x144   CMD_ERR1-7     RO    0         completions with status 1 to 7, at
                                       0x144 + 4 (status - 1), counted as CMD_DONE
0x160   COMMITS        RO    0         commits completed
0x164   EX_REFUSED     RO    0         inserts refused with STASH_FULL
0x168   STASH_USED     RO    0         [6:0] stash entries in use, all stages
0x16C   STASH_HIGH     RO    0         [6:0] largest STASH_USED since reset
0x170   STASH_STAGE    RO    0         stash entries in use in stage *s* at
                                       [8s+4:8s], 0 for stages the instance lacks
======  =============  ====  ========  ==============================================

Statistics are 32-bit counters that wrap.

===  ===============  ===============================================  ========
Bit  Status           Set when                                         Set in
===  ===============  ===============================================  ========
0    P0_OVERFLOW      a port 0 header is refused                       *c* + 2
1    P1_OVERFLOW      a port 1 header is refused                       *c* + 2
2    CMD_ERR          an error completion is given                     *e* + 1
3    EX_REFUSED       an insert is refused with STASH_FULL             *e* + 1
4    P0_FRAME_ERR     a port 0 header is accepted with the error flag  *t* + 2
5    P1_FRAME_ERR     a port 1 header is accepted with the error flag  *t* + 2
6    P0_PARSE_ERR     a port 0 header has a parse error                *t* + 14
7    P1_PARSE_ERR     a port 1 header has a parse error                *t* + 14
===  ===============  ===============================================  ========

A status bit reads 1 from the cycle given in the table. In the table, *c* is
the cycle in which the refused header was complete, *t* the cycle in which the
header was accepted, and *e* the first cycle in which the completion is in the
four-entry completion queue. Let *v* be the first cycle in which the
completion is valid on ``m_cpl``, and *k* the cycle in which the command's
last beat was accepted. When ``m_cpl_tvalid`` is low in cycle *v* - 1, *e* is
*v*. Otherwise *e* lies from *k* + 4 to *v*. Each statistic counts in the
cycle in which its status bit is set. CMD_DONE, CMD_ERR1-7 and COMMITS count
in *e* + 1, Pn_ACCEPTED in *t* + 2, and Pn_STARTED two cycles after the
frame's first beat.

A W1C write clears the status bits set before the cycle in which it takes
effect. A bit set in that cycle stays set.

``d_irq`` is high while any status bit is set with its enable set.

Requests that meet
------------------

The outcome, or the freedom of order, where two requests can meet on one
place:

* A header whose timestamp equals a commit's time T gets the new epoch.
* A write by a command takes effect in one update slot. Headers accepted
  before that slot do not see it, and headers accepted after it do, which
  matters only for state that is not shadowed or for a header of the shadow
  epoch during a commit.
* A wildcard burst writes only rules that are invisible in both epochs, so
  lookups during the burst never match a partly written rule. A cuckoo move
  keeps the flow findable on every lookup.
* A counter read sees exactly the updates of the headers accepted before its
  update slot. A held update of a frame longer than the window counts from the
  cycle *a* given in `Counters and meters`_, whose bounds also say which reads
  may or may not include it.
* A charge at a frame's end and a header on the same meter are applied in
  the order of their acceptance cycles, with the charge placed at *a* as
  above. A meter written by MTR_CONFIG before *a* takes the charge on its new
  buckets, with the color the packet was given under the old configuration,
  and takes none if the write disabled it.
* A read with clear that runs before a held update leaves the counter with
  the held update alone once it is made.
* While an earlier completion waits on ``m_cpl`` (``m_cpl_tvalid`` high in
  cycle *v* - 1), a W1C write that takes effect from *k* + 6 to *v* + 1 may
  clear CMD_ERR or EX_REFUSED or leave it set, because the bit is then set in
  a cycle from *k* + 5 to *v* + 1 (see `Registers`_).
* A register write is used by headers accepted 32 or more cycles after its B
  response. Headers in flight at the time of the write can see the old or the
  new value, field by field.
* A command cut by the instance's reset gets no completion and changes
  nothing that the reset does not clear. The ring must restart at a command
  boundary.

Reset
-----

``rx_rst`` and ``tx_rst`` each reset one instance and never disturb the other.
A reset of one cycle is enough. A reset clears the instance's control state:
tables read empty, counters read 0, meters are unconfigured, the epoch is 0,
segment map position *p* holds segment *p* in both epochs, no commit is
pending, the header queues are empty, the sequence numbers and statistics
restart, and the registers take their reset values. Every RSS context has hash
type 0, so a header with fate RSS gets hash 0 and ``rss_v`` 0 until RSS_KEY
writes the context, and every indirection entry reads as queue 0 until
RSS_TABLE writes it. RAM contents are never assumed, because visibility bits
and written flags in flops guard every RAM. While in reset, ``s_cmd`` and the
AXI4-Lite channels are not ready, the taps accept nothing and no output is
valid. A transfer in the first cycle after reset is handled normally. An
AXI4-Lite read or write whose response was not yet given when the reset came
gets no response, so the AXI4-Lite master must be reset with the instance, as
the command ring must restart at a command boundary.

Each tap keeps following ``tvalid`` and ``tlast`` during its instance's reset.
A frame that spans the reset is ignored to its ``tlast``, and a frame that
starts in the first cycle after reset is captured. The frame trackers are
cleared only by ``por``, which must be held high for at least one cycle at
power-up while the taps are idle. ``por`` resets nothing else.
