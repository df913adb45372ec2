Test plan
=========

The block is verified by unit testbenches for the hardest units and by a
top-level C++ testbench against one transaction-level reference model. Both
are self-checking, run on fixed seeds from random register state with every
bound checker on, and are run by ``make test``. Expected values come from
models written from :doc:`interface`, from tshark for parser fields, and from
zlib's ``crc32`` for the CRC-32 bucket index, never from the design.

Unit testbenches
----------------

==========  ==================================================================
Unit        What the testbench covers
==========  ==================================================================
ram         Both wrappers in flop and macro mappings at every size the design
            uses, random reads and writes against a model.
parser      Frames written by scapy to a pcap and dissected by tshark: every
            protocol and tunnel combination, VLAN counts, IPv4 options, IPv6
            extension headers (some pushing L4 past the window), truncated and
            malformed headers, and the length rule, back to back and with gaps,
            update markers, reset and moved tunnel ports.
compress    Random longest-prefix and range entries against a model, epochs,
            view copies, the visibility query and reset in mid-traffic.
wcam        Full-size random rule sets, 64-rule bursts over 16 update slots
            against lookups, epochs, segment swaps through the spares, view
            copies, and both the receive and transmit sizes.
exact       Random inserts and deletes through the update bus, lookups on
            every slot, duplicates during moves, stash fill and refusal,
            delete, commit and retry, epochs, and bucket indices against zlib.
update      Behavioural table models at the real slot offsets: every command
            and every error status, back-pressure, bursts during a commit wait,
            stash full then delete, commit and retry, reset in mid-command and
            a command in the first cycle after reset.
cntmtr      Counters and meters against a model: every header on one counter
            and one meter, A, B, A patterns, reads with and without clear, the
            slow committed bucket and the clock step cases.
rss         Toeplitz hashes against a model for every hash type, inner and
            outer, and table and key writes between lookups.
core        A smoke test of both instances at the top level.
==========  ==================================================================

Top-level tests
---------------

================  ===============================================================
Test              What it covers
================  ===============================================================
smoke             Registers, a NOP, the default pass of both instances, one rule
                  of each kind.
line_rate         64-byte GRE and IPv6 traffic on both ports of both instances at
                  line rate while commands keep the update slots busy. Measures
                  Mpps, overflows, accept-to-result latency (exactly L) and frame
                  start to result (at most L + 4).
burst_rate        Fourteen 64-rule bursts under full traffic, back to back and
                  with a commit after each. Measures rules per second.
commit_edge       Commit times equal to a packet's timestamp and just below it on
                  both ports. Each packet's epoch follows its own timestamp.
cmd_errors        Every error status with back-pressure on the completions.
frame_errors      Frame errors, runts, parse errors and long frames.
overflow          Queue overflow by overdriving a port.
reset_rx,         Each instance's reset alone in mid-traffic and mid-command
reset_tx          while the other runs on, with a frame and a command in the
                  first cycle after reset.
exact_stash       Exact flows that share both buckets, so the stash fills.
jumps             A rule set that reaches every stage through jumps and defaults.
================  ===============================================================

Cases for parts not built yet
-----------------------------

These cases enter the suite with the units they test.

* Meters: every packet on one meter at line rate, and A, B, A patterns,
  against the reference meter (design review R1). Synthesis timing of the
  token loop (R2).
* Meters: PIR 1 B/ns, PBS 100,000 B, CIR 0.001 B/ns, CBS 10,000 B and a
  1,000-byte packet every 1 ms must stay green (S1).
* Counters and meters: 1,514-byte frames whose IPv4 total length says 46 must
  be counted and charged 1,514 bytes (S2).
* Meters: a backward step of the time bus by 1 s must not stop the refill
  (S5).
* Cuckoo mover: a seeded random fill to 95% with no refusal and the stash
  never over 16, a path that would visit a bucket twice (R4), and a flow
  looked up on every slot while it is displaced (R4, R5).
