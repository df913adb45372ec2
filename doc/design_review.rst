Design review
=============

Each row below is a case in which the design, as first laid out or as
later changed, failed or could have failed: operations that meet on the same
state, full queues, errors and resets in mid-operation, and the cycle
budgets. A row gives the failing case, its severity, the fix now in the
design, and the test or run that covers it. Where a row's fault was not in
the design as built, its Fix column says why.

Rows R1 to R9 and S1 to S6 concern the architecture, and rows T1 to T4 the
timing of the whole block and the code. Rows P1 to P12 came with the
floorplan changes (registered reset copies, the registered time bus and the
registered segment boundary). Rows M1 and M2 concern the two-port RAM built
from two copies of single-port macros, which behaves as an exact 1R1W RAM
that returns the old value on a same-cycle read and write (the
``dfc_ram_1r1w`` proof of ``make formal``). Row U1 concerns the early start
of a wildcard burst behind a commit.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Every header hits one meter on consecutive slots. Each reads the meter
       state before the earlier ones write it back, so one refill is credited
       several times, and an A, B, A pattern loses A's first charge.
     - high
     - Forward every in-flight update of the same meter, tokens into the token
       update and the newest time into the elapsed-time subtraction.
     - ``cntmtr`` unit test (every header on one meter, A, B, A patterns) and
       the ``counters_meters`` top-level test, against the reference meter.
   * - R2
     - The meter's add, cap, compare and subtract form four carry chains in one
       loop cycle, far over 3.125 ns at the slow corner.
     - medium
     - Precompute refill minus length, refill minus cap and cap minus length a
       cycle earlier, so the loop is three parallel adds and a select.
     - The meter's paths in the stitched timing of ``make synth``
       (``syn/README.rst``).
   * - R3
     - A 64-rule burst writes 64 actions into one single-port action RAM, one
       per update slot, so a burst needs 64 slots (20 M rules/s).
     - medium
     - Four action banks by rule index modulo 4, one action per bank per slot.
     - ``burst_rate`` top-level test (77 M rules/s back to back) and the
       ``update`` unit test.
   * - R4
     - A cuckoo path visits bucket A twice. Bucket words are written whole from
       the copies read in the search, so the second write of A restores a
       stale way and an entry is lost.
     - high
     - The displacement search refuses a path that visits a bucket twice.
     - The mover's bound checker (no bucket listed twice), the mover model
       (``make mover-model``), the ``update`` unit test, and the ``exact_fill``
       and ``exact_path8`` top-level tests (a path of eight moves, every moved
       flow still hitting afterwards).
   * - R5
     - During a move one entry sits in two ways with the same key. A one-hit
       assumption fails, and the move writes into a visible place.
     - medium
     - A move keeps the entry's visibility bits and is the one write allowed
       into a visible place. The hit select is a priority select whose
       assertion allows equal duplicates.
     - The duplicate-hit assertion in the exact table's checker, the ``exact``
       unit test (moves with duplicates), ``exact_fill``, which looks up
       flows on every slot of their port while they are moved, and
       ``exact_path8``, which looks up the eight flows of one path in every
       slot of both ports throughout the insert.
   * - R6
     - The stash is full and an insert is refused. The host deletes a stashed
       entry and retries, but the place stays visible in the active epoch, so
       the retry is refused, and stashed entries never return under churn.
     - high
     - Places are freed by the commit's view copy. Stash entries move back
       right after the copy. A retry after a delete succeeds after the next
       commit.
     - ``stash_retry`` top-level test, and the ``exact`` and ``update`` unit
       tests.
   * - R7
     - A port 1 header stamped T - 2 waits while a port 0 header stamped T
       flips the epoch, so the port 1 header gets the new rules, depending on
       the slot phase.
     - high
     - While a commit is armed each header's epoch comes from its own
       timestamp against T. The switch waits until no older header is waiting
       or being captured on either port.
     - ``commit_edge`` and ``commit_both_ports_below`` top-level tests.
   * - R8
     - A frame ends during reset and another starts in the first cycle after
       it, or a command's last beat arrives after a reset that cut it. The tap
       or the decoder takes a tail for a start.
     - medium
     - Taps follow tvalid and tlast through reset. The command ring restarts
       at a command boundary with the instance's reset.
     - ``reset_rx``, ``reset_tx`` and ``power_on`` top-level tests, and the
       ``update`` unit test (reset in mid-command and mid-burst).
   * - R9
     - A burst followed by a commit stalls the engine for the L-cycle drain, so
       a commit per burst brings the insert rate to about 60 M rules/s.
     - medium
     - A burst after a commit writes its rows and actions during the drain and
       sets its visibility after the copy.
     - ``burst_rate`` top-level test (76 M rules/s with a commit after every
       burst).
   * - S1
     - A meter with PIR 1 B/ns, PBS 100,000 B, CIR 0.001 B/ns and CBS 10,000 B
       sees a 1,000-byte packet every 1 ms. Clamping the elapsed time to the
       larger bucket's fill time (100 us) credits the committed bucket 100 B
       per packet instead of 1,000 B, so conforming traffic turns yellow.
     - high
     - Saturate the elapsed time at 2^40 - 1 ns and cap each bucket at its
       own burst size, which equals clamping the elapsed time to each bucket's
       own fill time.
     - ``cntmtr`` unit test and ``counters_meters`` top-level test, both with
       this case.
   * - S2
     - A sender marks 1,514-byte frames with an IPv4 total length of 46. The
       meter and byte counter are charged 60 bytes, about 25 times too little.
     - high
     - Count the true length. Hold an open frame's counter update to its tlast,
       and charge the meter the difference from the estimate then.
     - ``length_true``, ``length_limits``, ``length_line_rate``,
       ``length_reset`` and ``length_overdrive`` top-level tests, and the
       ``cntmtr`` unit test (held updates, charges up and down, empty and full
       buckets, every header on one meter, reset while held).
   * - S3
     - Rule 5 denies a subnet and rule 6 allows a wider range. Changing rule 5
       needs a delete, a commit, an insert and a second commit, and between the
       two commits denied packets are allowed.
     - high
     - Two spare 64-rule segments per stage and a segment map with a copy per
       epoch. The host writes the replacement segment into a spare and swaps
       it in with one commit.
     - ``seg_replace`` top-level test and the ``wcam`` unit test.
   * - S4
     - A delete of rules 0 to 63, a commit and a burst into 0 to 63 are queued.
       The burst is refused or succeeds depending on when it arrives, or it
       overwrites rows that old-epoch headers still match.
     - high
     - A burst writes during the commit wait only if all its rules are
       invisible in both epochs. Otherwise it waits for the view copy and is
       checked then.
     - ``burst_behind_commit`` top-level test and the ``update`` unit test.
   * - S5
     - The PTP clock steps back by 1 s. Every meter then sees a negative
       elapsed time, keeps its later time and refills nothing for a second, so
       traffic turns red.
     - high
     - A time behind the meter's by more than 1,000 ns refills nothing but is
       taken as the meter's new time.
     - ``cntmtr`` unit test and ``counters_meters`` top-level test, both with
       a 1 s step back.
   * - S6
     - The tap frame trackers must survive the instance reset, so nothing
       clears them at power-up. A tracker that wakes up inside a frame drops
       the first frame after reset.
     - medium
     - A power-on reset input, ``por``, clears the frame trackers. The
       instance resets leave them running.
     - ``power_on`` top-level test, from random initial state.
   * - T1
     - The update bus leaves ``dfc_update`` as single drivers and reaches every
       table unit of every stage. One bit of ``upd_mask`` drives 109 pins in the
       receive core, and ``upd_data`` crosses a stage that is mostly macros to
       reach the segments' row inputs.
     - high
     - A register hop (``dfc_update_hop``) at the inputs of every stage and
       one each for compress and the post section register the request
       forward and the ready and responses back. The wcam keeps a registered
       copy of the row write beside each group of six segments and takes its
       request one cycle ahead of its marker, so every write and visibility
       change lands in the same cycle as before. The engine sees each
       transfer one cycle after the accept.
     - The core and hop checkers (each transfer exactly one cycle after its
       accept, no request taken twice) and the wcam checker (writes only in
       the update slot), in the ``wcam``, ``core`` and ``update`` unit tests
       and the top-level suite, and ``burst_rate`` on both instances. The
       misses were found by the hierarchical synthesis (receive core
       -6,330 ps stitched) and the earlier bottom-up layout (transmit stage
       -3,949 ps after placement). ``make synth`` on ``f7838bd`` finds no
       path between units with less than 312.5 ps to spare.
   * - T2
     - The mover's breadth-first search selected the next candidate with
       64-way selects off its list head and wrote the node flags in the same
       cycle, about 24 logic levels.
     - medium
     - The candidate is loaded one step ahead, so the search takes the same
       cycles with the selects off the path.
     - The hierarchical synthesis, now ``make synth`` (``dfc_update_tx``
       from -23 ps to +1,071 ps), the
       ``update`` unit test, ``exact_fill`` and ``exact_path8``.
   * - T3
     - ``STAGE`` reaches the lookup units only as a compare constant, yet as a
       parameter it makes the four receive stages four different netlists, so
       one hard macro cannot serve them all.
     - medium
     - None in the RTL. ``make pnr`` now lays out each unit alone, and one
       layout of a stage unit serves every stage, because the stage number
       changes only a compare constant (``pnr/README.rst``).
     - ``make pnr`` (``pnr/README.rst``).
   * - T4
     - The completion FIFO wrapped its pointers at their width, so a depth
       other than a power of two lost or repeated completions.
     - low
     - The pointers wrap at the depth.
     - The FIFO proof of ``make formal`` at depths 4 and 3.
   * - P1
     - The port reset falls at cycle r and a frame starts at r or r + 1. With
       the ingress on a two-deep reset copy, the tap tracker sees the frame
       start, but the capture, queue and sequence counter are still held, so
       the header is lost and the started count misses it.
     - high
     - The port-facing units (the ingress with its trackers and capture, the
       command input and completion FIFO of the update engine, the registers
       and the result register) keep the port reset. Every other unit takes
       its own registered copy, one cycle deep, and large state a second copy
       a cycle later. Each unit's checker asserts the copy's delay and that
       the depth is at most the unit's register offset from the port-facing
       unit on the lookup path and on the update bus.
     - ``reset_pulse_rx``, ``reset_pulse_tx``, ``reset_long_rx`` and
       ``reset_long_tx`` (a one-cycle and a long reset in mid-traffic, then a
       frame start on each port, a command beat and an AXI4-Lite read and
       write in the first cycle after it), the ``core`` unit test, and the
       copy assertions of the unit checkers.
   * - P2
     - A one-cycle reset at x and a command beat or AXI4-Lite write at x + 1.
       With readies taken from a copy, the beat is accepted and wiped by the
       copy at x + 2, so no completion or response ever comes. Readies and
       valids are also high during the port reset itself.
     - high
     - Port readies and output valids come only from the port-facing units,
       which leave reset with the port reset.
     - The reset tests of P1, the bench's check that no ready or valid of an
       instance is high while its reset is, and the same check in the core
       checker.
   * - P3
     - A register is placed in front of the tap capture. A header then enters
       its queue a cycle later, a frame whose queue entry falls on update
       position 15 is accepted at 17, past L + 4, and the frame end report
       moves.
     - medium
     - No register in front of the capture. The length of a beat is added a
       cycle after the capture flops, which moves the frame end report by one
       cycle, so the specification restates the true-length lead as 12
       cycles.
     - ``line_rate`` (frame start to result at most L + 4), ``length_limits``
       (a sweep of ``tlast`` across the 12-cycle lead) and the other length
       tests.
   * - P4
     - MTR_CONFIG stores the time of the registered time bus, a cycle older
       than the value the specification named, so a header a few ns after a
       configuration refills a different amount in the design and in the
       reference model.
     - low
     - Every time value of the specification (frame timestamp, commit time
       reached, meter configuration time) is defined on the one registered
       time bus.
     - ``meter_config_time`` (frames within a few ns of a configuration, read
       back with MTR_READ), ``commit_edge`` and ``commit_both_ports_below``.
   * - P5
     - A one-cycle reset in mid-traffic. The units behind the ports clear one
       cycle after the port, so a header at the end of the post section
       reaches the result register in the first cycle after the reset, and a
       completion, statistic event or commit request of the engine can reach
       its port-facing unit in that cycle too. The result would belong to a
       header accepted before the reset.
     - high
     - The port-facing units ignore every input from a unit behind them while
       the port reset is high and for two cycles after it falls
       (``DFC_RST_TAIL``), and a register read of a level such as the stash
       counts returns its reset value then.
     - The ``core`` unit test (a one-cycle reset with a result due one to
       four cycles later, at four slot phases) and ``reset_pulse_rx`` and
       ``reset_pulse_tx``.
   * - P6
     - A one-cycle reset, and a command beat taken into the empty input slice
       in the first cycle after it. If the tail ignored the engine's ready
       but not the slice's valid, the beat would be taken twice.
     - medium
     - Not in the design. The update engine masks both sides of the
       handshake between the input slice and the decoder in the same cycles,
       so the beat is taken once, two cycles later. No unit behind the ports
       pops a queue of a port-facing unit.
     - The ``update`` unit test (a NOP, an unknown opcode and a COMMIT in the
       first cycle after a one-cycle and a four-cycle reset, each with exactly
       one completion), ``reset_pulse_rx`` and ``reset_pulse_tx``.
   * - P7
     - A command taken in the first cycle after a reset whose completion or
       commit request reaches its port-facing unit within the tail would be
       dropped, and the ring would hang.
     - medium
     - Not in the design. The decoder sees the beat two cycles after the
       reset falls at the earliest, and the first completion or commit
       request follows two cycles after that, past the tail.
     - The ``update`` unit test cases of P6, the engine checker's assertion
       that no dropped completion belongs to a command taken after the reset,
       and the commit tail property of the ingress proof.
   * - P8
     - A register on the unit copy samples a level held on a group copy a
       cycle after the tail, so the registers read a stale stash count after
       a short reset and ``STASH_HIGH`` keeps it.
     - medium
     - Not in the design. The stash and its count are on the exact table's
       unit copy and reach the registers with no register in between, and
       only the table visibility sits on group copies.
     - ``reset_pulse_rx``, ``reset_pulse_tx``, ``reset_long_rx`` and
       ``reset_long_tx`` (part of a stash filled before the reset, and
       ``STASH_USED``, ``STASH_STAGE`` and ``STASH_HIGH`` read as 0 first
       after it), and the registers checker (stash levels read as 0 in the
       tail).
   * - P9
     - A wildcard burst's visibility write is still on its way to the stage
       when the next burst checks the same rules through the visibility
       query, so the second burst overwrites a visible rule.
     - medium
     - Not in the design. The engine's transfer is the unit's own accept at
       its marker, the visibility is written at the end of that cycle, and
       the next command's query reads it four cycles later.
     - The ``update`` unit test (two overlapping bursts back to back in the
       last stage and a repeated LPM_WRITE, both expecting VISIBLE), and
       ``update_stress``.
   * - P10
     - MTR_READ refused a meter field with bits 79:74 set while MTR_CONFIG
       configured the meter at the index modulo 1,024.
     - low
     - Both commands take the meter index from bits 79:64 and give BAD_ARG
       at 1,024 or more.
     - The ``update`` unit test (indices 1,024 and above) and ``cmd_errors``.
   * - P11
     - An RSS table write of a command cut by the reset reaches the RAM in the
       first cycle of the reset copy, and the specification did not say what
       an RSS context reads after reset.
     - low
     - The RAM write is harmless because the context's written flag and hash
       type sit on a group copy that clears a cycle after the last such
       write. Every other RAM written from an update op has the same order.
       The specification now says that an RSS context reads hash type 0 and
       queue 0 until it is written.
     - The ``rss`` unit test (headers on contexts not yet written, and a reset
       with a table write in flight).
   * - P12
     - An AXI4-Lite read or write cut by the reset gets no response, which the
       specification did not say.
     - low
     - The specification says so, and that the AXI4-Lite master must be reset
       with the instance.
     - Not tested, because a master that is reset with the instance sees no
       transaction in flight.
   * - M1
     - The live bits of the two-port RAM need a reset. If they left reset
       later than the counter written flags or the meter enable flags, a
       write between the two releases would set a flag while its live bit
       is then reset to the other copy, and the next read would return a
       stale word.
     - medium
     - The wrapper takes a reset input, driven by the reset copy of the
       written and enable flags of its unit.
     - The ``ram`` unit test (reset in mid-traffic at every size), the
       ``dfc_ram_1r1w`` proof of ``make formal``, and the reset phases of
       the ``cntmtr`` unit test and of the top-level reset tests.
   * - M2
     - Without a write mask no 128-bit counter pair can share a wider word,
       so only ``fakeram7_2048x39`` keeps one instance under about a hundred
       macros. That costs 74 macros and 0.248 mm2 per instance, about three
       times the macro area of the 1R1W register files it replaces.
     - low
     - The shape and its area are stated in the microarchitecture and the
       synthesis results.
     - ``make synth`` (block area) and the ``cntmtr_rx`` and ``cntmtr_tx``
       layout levels.
   * - U1
     - A wildcard burst queued behind a commit may start early, during the
       commit's drain. The engine queried the visibility of the next
       command's segment and tested the answer two cycles later against the
       next command again. When the commit completed in between, the burst
       had become the head, so the test and the writer start used the command
       behind it or a stale order slot. The burst then completed OK without
       being written, and a later burst into visible rules could be written
       over them at once while its completion said VISIBLE.
     - high
     - The early check is dropped when the head completes during its query,
       and the burst then takes the normal path.
     - ``burst_behind_commit_sweep`` (seeds 1 to 4 take the burst's last
       beat 0 to 12 cycles before the commit's completion, on both
       instances), which failed at 4 cycles before the fix, and the update
       checker, which fails a writer start while the writer is busy.
