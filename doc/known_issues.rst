Known issues
============

Each line names a missing feature, a missed target, a weakness or a failing
test, with its reason. Tests listed here still run in ``make test``. Their
failures are reported as known and do not fail the target.

Features not built yet
----------------------

* Routed netlists are proved equal to their RTL only level by level in
  ``make pnr``, because no layout level holds ``dfc_top``. The whole of
  ``dfc_top`` does not fit in one synthesis run on a machine with 23.5 GiB
  of memory (it ran out of memory after 10 minutes 46 seconds in mapping), so
  ``make synth`` synthesizes it block by block and stitches the netlists.
* ``dfc_top`` is timed for setup only by the router's timer, with the
  extracted models of its five stages and without wires. Its 762.5 ps
  (``make synth`` on ``7865dd3``) lie on the meter path to which synthesis
  gives 88.3 ps in the receive core, so the figure of ``dfc_top`` is not
  comparable with those of the cores.
* ``make pnr`` lays out every unit alone at full size and ``dfc_wcam``,
  ``dfc_stage`` and the transmit ``dfc_core`` flat at reduced table sizes.
  The smallest transmit core that the size parameters give holds about
  635,000 cells after synthesis, above the 300,000 that one layout run is
  meant to hold, because the burst buffer of ``dfc_update`` (about 140,000
  cells for two banks of 64 rules), the parser, the ingress and an exact
  table of 256 buckets have no size to reduce. ``dfc_top`` would hold well
  over 1.5 million and has no level.

Missed or partly measured targets
---------------------------------

* The 95% exact fill is run in the suite (``exact_fill``) on the transmit
  instance only. Each insert takes at least two update slots, so the transmit
  fill runs for about 217,000 cycles (27 minutes in the simulator at a load
  average near 45). The receive fill (``+inst=rx``, about 440,000 cycles) is
  measured by ``make top-figures`` and is not in the suite.
* The receive core was not buffered before the update bus was registered,
  so the part of its earlier 6,330 ps miss that buffering alone would have
  removed is not known. The transmit core of that time came to -25.5 ps after
  buffering, all in the old mover. These figures are kept in the section
  Buffering before the RTL change of ``syn/README.rst`` as of ``256763a``.
* In the stitched cores of ``make synth`` on ``7865dd3`` the least setup
  margin is 88.3 ps, in the receive core, on the meter's refill multiply from
  ``u_meter.cfg_reg[3][34]`` to ``u_refill_p.column_reg[58]``. Six bits of
  that multiply have less than the tenth of the period (312.5 ps). Its RTL did
  not change with the two-port RAM, and on ``d55852a`` no meter endpoint of
  either core had less than 312.5 ps. The ``cntmtr_rx`` layout (``make pnr``
  on ``fb85bde``) met setup by 678.1 ps. No other endpoint of either core
  has less than 312.5 ps.
* ``make gate-sim`` runs the checkers of ``dfc_cntmtr`` and ``dfc_parser`` on
  their netlists with some checks changed, because they probe RTL registers
  and wires that the netlists do not keep. In the counter checker the reset
  copy checks of the unit and of the length fix are turned off, and the
  bank response, bucket limit, frame end queue, held update and length fix
  checks have their probes tied so that they never fire. In the parser
  checker the reset copy check is turned off. Both checkers rebuild the unit's
  reset copy from the port reset for their other checks.
* Hold is met at the fast corner on every level of ``make synth`` only after
  its hold repair, which adds 7,875 to 7,879 cells to each stage and 1,221 or
  1,222 to each core (``make synth`` on ``7865dd3``). As stitched, the write
  data pins of the macros of ``dfc_resolve`` and ``dfc_rss`` miss by up to
  20.2 ps, and those of the meter state RAM of ``dfc_cntmtr`` by up to 6.4 ps.
  The repaired netlists are for timing only, so layout must pad these paths
  again. The cores and ``dfc_top`` are checked after the repair with stage
  models extracted before it. The power figures of ``syn/README.rst`` are
  vector-free estimates on unbuffered netlists.
* The stage input ports miss hold at the slow corner by up to 2.5 ps before
  the repair (4,675 endpoints in ``dfc_stage_tx0``), because the 30 ps
  minimum input delay does not cover a flop's hold time there. ``make
  synth`` times hold at the fast corner only, and the router's repair pads
  these paths too.
* The bottom-up layout with the wildcard segments as hard macros was set
  aside. Its stages did not route over the segment abstracts, which block M1
  to M6, and its stage runs were stopped by the out-of-memory killer at 6.3
  and 9.7 GB. ``pnr/README.rst`` keeps its best figures.
* ``core_tx``, the transmit core at its smallest sizes (``pnr/levels.txt``;
  640,173 cells after synthesis), met every check of ``make pnr`` on
  ``a868bf1`` in its one attempt, but with 2.2 ps of hold to spare at the
  fast corner after routing, against the 40 ps that hold repair aims at. Its
  hold repair after the clock tree added 217,228 buffers, a third of the
  synthesized cells, to reach that margin on estimated wires. The router's
  process peaked at 13.09 GB. The earlier attempt on ``7865dd3``, with the
  block's port groups on the ideal clock, was stopped for time in the hold
  repair after the clock tree (``pnr/README.rst``, Known limits).
* The flow's KLayout DRC is not part of ``make pnr``. On the segment it
  reached line 142 of the 561 lines of the ASAP7 deck in 38 minutes and was
  stopped, so only the router's DRC and the antenna check are clean.

Weaknesses
----------

Two-port RAM
~~~~~~~~~~~~

* The two-port RAM wrapper relies on the project's own macro models, which
  hold read data between reads and leave it alone on a write. The
  platform's own Verilog view of ``fakeram7_2048x39`` drives X on an idle
  cycle and loads the old word on a write. No user reads data later than
  the cycle after its read, but the wrapper's unit test, the RAM checker and
  its proof check the hold only against the project's models.
* The live bits of each counter bank are decoded from the same write index
  as the bank's written flags, so the bank decodes its 4,096 words twice.
  A rough count on the synthesized netlist of ``b2b2e2b`` puts about 31 % of
  the cells of ``dfc_cntmtr_rx`` in the live bits and their decode.
* At the reduced sizes of ``core_tx`` (128 counters and meters) every
  two-port RAM still takes whole 2,048-word macros, 42 of them with about
  1/16 of each used, 0.141 mm2 against 0.003 mm2 with the earlier register
  files.
* With a depth that needs three or more macro rows (more than 4,096 words),
  the row select of the two-port RAM widens in a way that Verilator's lint
  refuses. No supported size reaches it.
* The single-port RAM wrapper (``dfc_ram_sp``) honours its write mask only
  when it is built from flops (4,096 bits or fewer). Built from macros it
  writes whole words. Every user of the macro form passes an all-ones mask
  today (the only partial mask, that of the wildcard tiles, is on the flop
  form), so a new user with a partial mask on a larger memory would corrupt
  the bytes it means to keep. Nothing checks for it.

Tests and models
~~~~~~~~~~~~~~~~

* ``dfc_hdr_queue`` does not guard a pop on an empty queue. The ingress only
  pops a queue that is not empty, which the formal proof assumes and the
  ingress checker asserts.
* The order in which the exact table picks between equal duplicate hits
  cannot be seen at its outputs, so no test checks it.
* ``exact_path8`` fills every lookup slot of both ports with the eight flows
  of the path in turn, so each moved flow is looked up on one slot in eight
  of each port rather than on every slot. A single flow on every slot of its
  port while it moves is covered by ``exact_fill`` and by ``exact_paths``,
  which looks up one moved flow alone on port 0 during each walk.
* In the chains of ``exact_paths`` every way of a full bucket leads to the
  same next bucket, so the search never chooses between branches on its paths
  of five to seven moves. The order in which the search takes several
  branches is checked only through the random fills of ``exact_fill`` and
  ``random_policy``, whose paths are shorter.
* The keys of ``stash_stages`` share both buckets in their stage, so each of
  its stash entries comes from a search that reads only the key's own two
  buckets.
* ``tunnel_ports`` writes the tunnel port registers only while the taps are
  idle, so a header in flight during the write, which may take either port,
  is not driven.
* ``exact_path8`` sees the displacement search only through its outcome (the
  completion's place, the place each moved flow's delete reports, the hits
  and the stash count), not through the order in which buckets are read.
* No test checks the cycle in which a status bit is set. The registers
  checker checks in simulation that a write-1-to-clear in the cycle of a set
  leaves the bit set, and the top-level tests compare IRQ_STATUS only after
  the events that set it.
* A meter read under traffic is checked against every meter state that its
  update slot allows, because the specification places that slot only within a
  range, from less than L - 8 cycles before the read is accepted to more than
  L - 8 cycles before its completion. In ``counters_meters`` about 12 reads
  per instance, and in ``length_line_rate`` 43 to 67, match one of a few
  states. A read does not narrow the states that later headers are checked
  against. Reads made after the traffic has drained always have one allowed
  state.
* A counter read is matched against every update slot from L - 1 cycles
  before its acceptance to its completion, which is wider than the
  specification allows at both ends. Counter reads are matched one by one, so
  the model does not check that the reads of one counter take their update
  slots in command order.
* ``keep_window`` keeps every header byte in the kept bytes of its beats and
  puts its partly kept beats and ``tkeep`` holes after the headers, because the
  reference model builds the header vector from contiguous frame bytes. A
  partly kept first beat that cuts the headers is not tested. Its frame mix is
  fixed and the test is short (about 2,000 cycles).
* The reference model tries every order of the held meter charges taken
  before one header only when they number five or fewer. Beyond that it takes
  them in the order of their earliest placement. The tests do not reach six,
  because each port holds at most one update.
* The reset copy depth of each unit is checked against register offsets that
  are written as constants in its checker (for example 4 on the update bus and
  L - 8 on the lookup path), counted from the units in front of it. A change
  of those units' depths leaves the bound stale without any failure.
* ``irq`` is checked only in ``cmd_errors``. The commit completion is checked
  against a lower bound of L cycles after the first cycle in which the value
  of ``time_ns`` in the previous cycle is at or above T, which can come before
  the switch, and ``update_commit_time`` checks that a commit whose time never
  comes does not complete.
* ``length_true`` holds no charge at ``tlast`` any more, because with L of 64
  and 34 every long frame of the test has ended by the time its header is
  looked up. ``length_limits`` and ``length_line_rate`` read back held
  charges.
* The frame end report queues are sized from the slot arithmetic (20 reports
  per receive port, 11 per transmit port) and the counter checker asserts
  that bound. ``length_overdrive`` drives every port with back-to-back
  three-beat frames behind a full header queue, which is the case that fills
  them, but how deep the queues then get is not measured.
* The end report rules of the ingress (the true length and which frames owe a
  report) are checked by the ingress checker in simulation only. The ingress
  proof connects the new outputs but states no property about them.
* The unit test of the counters and meters expects a held update in the exact
  cycle the microarchitecture gives (the first free cycle, port 0 first). The
  interface allows a window of six cycles, so a change of that choice needs
  the unit test's model changed with it.
* The counter checker's response-hold check is written on a packed copy of
  the bank responses, because Verilator refused the sampled-value function on
  elements of the unpacked port. Before that change a Verilator build of the
  top-level harness failed in banks 1 to 3 after power-up. ``make coverage``
  has since built that harness in Verilator, and every top-level run passed
  in it on ``da4eeff``, ``f7110c1`` and ``57e1e11`` (74 top-level runs in
  the last).
* A charge at a frame's end goes to whatever its meter holds then. If an
  MTR_WRITE reconfigured the meter in between, the charge uses the color
  given under the old configuration on the new buckets, and a meter disabled
  in between takes no charge.
* When several results are allowed for a header, the top-level bench applies
  the counter and meter updates of the first one that matches the block's
  result. A header in flight during a ``PORTn_CFG`` write may take either
  setting, and where both give the same result but name other counters or
  meters, the bench cannot tell which ones the block updated. ``random_policy``
  seed 1 showed this as three extra packets on one counter, so it now drains
  the taps before it writes a port setting.
* ``random_policy`` stores its high-fill exact flows in 4 buckets of each table
  in every stage, because a failed mover search reads every bucket of that
  closed region and slows the run. Its mover paths are short, and the full
  tables are filled only with ``+fill=full``, which is not in the suite.
* The driver model reuses the rows of a deleted wildcard rule only for a rule
  whose priority places it there among the live rules of its group, and it
  never moves a live rule to make room. The random tests place a new rule
  ahead of every rule of its group or behind them all, so freed rows between
  two live rules of a group are taken only by rules of other groups.
* A run of ``update_stress`` sees about half of the 529 ordered pairs of its
  23 operations (231 to 325 per instance in the two suite seeds on
  ``bac4b57``), so the other orders are reached only over more seeds (``make
  regress``). Pairs with a commit are the rarest, because a commit goes into
  one deck in three.
* The random tests charge few meter differences at ``tlast`` (0 to 4 per
  instance in a suite seed), because a charge needs a metered header whose
  frame ends late and whose IP length differs from the frame. The length
  tests cover the charges.
* ``random_policy`` writes 5 or 6 named meters per instance under traffic,
  and 0 to 28 headers meet one of those writes in flight. ``update_stress``
  writes 12 to 17, met by 2 to 33 headers. ``meter_config_time`` and
  ``meter_command_chain`` are the directed tests of headers near a meter
  write, the second with at least 20 such headers per instance.
* ``update_stress`` writes and deletes LPM and range entries only in tables
  that no template of its policy selects, because the driver model expands a
  rule's class codes once, when it is written. These writes are checked by
  their completions and by every result staying unchanged.
* The reference model lets each header in flight during an RSS key or table
  write take the old or the new context on its own. ``random_policy`` and
  ``update_stress`` add an order check on top (no result shows an older state
  of its context than a result before it), which holds only where the states
  differ in the hash or the queue of the header. The model also lets a header
  take a write sent up to L - 1 cycles after the header was accepted, and
  holds it to a write only once the write has completed, which is wider than
  the update slot rule at both ends.
* To start a frame in the cycle whose time equals a commit's time, the MAC
  model holds a frame that would still be on the tap in that cycle, so the
  port idles for up to one frame before it and then starts that frame ahead
  of its line-rate pace.
* ``update_stress`` keeps four commands queued on each ring at all times, but
  about half of its run is spent in commits, whose time is set about a
  thousand cycles ahead so that the frame started at that time is accepted
  after the switch is armed. Only bursts into invisible rules use the update
  slots then, so the slots are busy for about half of the run.
* Only ``stash_stages`` reaches every ``stash.stage`` bin.
* No test drives these rules of the interface, which rest on the RTL and on
  the models alone: a third IPv6 or GTP-U extension header cut by the frame
  end or the window, GTP-U with S or PN but not E and a nonzero next
  extension header type, GRE with a protocol type other than Ethernet, IPv4 or
  IPv6, a step of ``time_ns`` back below T while a commit is armed, an edit
  index without ``edit_v``, and writes to the unlisted bits of ``PORTn_CFG``,
  GENEVE_PORT and GTPU_PORT. GRE with a sequence number is sent only in the
  parser unit test. Whether a run sends a header with both the error flag and
  a parse error has not been measured.
* The reference model builds exact keys from the header vector alone, so no
  top-level test selects a class-code byte into an exact key. Its prefix match
  also compares value bits above the field's width, which the block ignores,
  so a test that wrote such bits to a table that rules select would expect
  misses that the block does not give. No test does.
* The driver model keeps a wildcard rule in its copy of the rule set even when
  the block refuses the command that writes it, so a test that let such a
  command be refused would expect hits on a rule that was never written.

Formal proofs and mutants
~~~~~~~~~~~~~~~~~~~~~~~~~

* ``make formal`` gives each proof and cover task 100 s. In the CI run on
  ``eb9071c``, one task at a time on two cores, the longest was the cover
  task ``dfc_exact_cover`` with 61.3 s (63.6 s of processor time), then
  ``dfc_meter`` with 41.5 s. On the shared machine at a load average near 50, an
  earlier single ``dfc_exact`` task of 30 s of processor time took 118 s of
  wall-clock time, over its 100 s limit, so ``make formal`` can still run out
  of time where other jobs hold the cores.

* The exact table proof replaces its RAM reads and both hashes with free
  values, and the wildcard proof its stride tiles, so neither checks what the
  RAMs store or where a key hashes. The unit tests cover those.
* The meter proof replaces the refill multipliers and the two bucket steps
  with free values. It checks that every charge, length fix and read starts
  from the time and tokens that the meter's last operation left, and that the
  time difference and the elapsed time, which are joined from pieces, equal
  those of a subtraction on whole words. The ``dfc_meter_bucket`` proof takes
  one bucket step alone, for any refill, burst size, length and starting
  tokens, and checks that its tokens after the refill, its tokens after the
  charge, its full bucket and its enough flag equal those of a step on whole
  token words. The refill multiply (rate times elapsed time), the choice of
  the color and of the buckets that are charged, the color-aware mode and the
  way a length fix sets the buckets are checked in simulation only, by the
  ``cntmtr`` unit test against its RFC 2698 model and by the top-level meter
  tests.
* The update bus hop proof places the real hops between a free engine and
  three model units. The units' ready rule is written in the harness after
  the units' own (an addressed request at the marker), and the engine's rules
  are assumptions, so the proof covers neither the units' nor the engine's
  logic. The engine's rules are checked in simulation only (``a_upd_hold``,
  ``engine_gap``).
* The core checker's ``update_wait_bound`` starts L + 32 cycles after reset,
  a margin taken from the slot arithmetic rather than measured, and a request
  that begins earlier is not bounded. The hop checker numbers the engine's
  requests by the cycle without a request that precedes each one, so it rests
  on ``engine_gap``.
* The commit epoch, counter bank and meter proofs are bounded (depth 10, 10
  and 16 from reset), so a fault that needs a longer sequence goes unseen.
* Every harness has a cover task, and ``make formal`` fails unless each of
  its cover statements is reached, so an assumption that shuts out the
  checked behaviour is caught. The ``pipeline`` and ``count_step`` tasks
  have no cover task of their own, because their assumptions are those of a
  covered task or a subset of them. In the update bus hop harness the marker
  wait reaches 16 cycles but never the 17 that ``hp_wait_bound`` allows, so
  that bound is one cycle looser than any wait the cover finds. A proof with
  16 passed its base case and failed its induction step, so the tighter
  bound is not proved.
* A meter proof that finds a fault ends as an error rather than a failure,
  because its counterexample from the bounded engine cannot be turned into a
  trace. ``make formal`` fails either way.
* Mutants M024 (``dfc_ram_sp.v``), M036 (``dfc_keybuild.v``), M059
  (``dfc_rss.v``) and M066 (``dfc_ram_1r1w.v``) survive their tests and are
  proved equivalent in ``make mutants`` by ``prove.py``, which drives Yosys's
  equivalence commands directly with the settings in ``dv/mutants/proofs``.
  eqy did not finish M036 or M059 (it had not partitioned ``dfc_keybuild``
  after 25 minutes, and it needed about 1.5 minutes for each of the 8,432
  partitions of ``dfc_rss``). The M036 and M059 proofs cover the whole unit,
  the M059 proof with its two RAM wrappers cut out at their pins. The M024
  and M066 proofs cover their RAM wrapper at one size only, with the
  behavioral macro models inside, the single-port wrapper at 64 x 96 and the
  two-port wrapper at 64 x 100, both sizes of the RAM test. Like any
  induction over registers matched by name, these proofs show that the two
  copies stay equal from any state in which the matched registers agree, not
  from reset alone.

Layout
~~~~~~

* Each level times every port from the clock at one of its own flops
  (``pnr/README.rst``, Constraints): the ports that face other units because
  inside the parent the neighbouring unit's flops hang on the same clock
  tree, and the block's port groups because the chip's tree is assumed
  balanced to the block's insertion delay. Hold between two units is
  therefore not checked in a unit level, only in the reduced container
  levels and in the stitched hold of ``make synth``. No skew between the
  level's reference flop and the flops outside it is budgeted beyond the
  clock uncertainty (60 ps setup, 20 ps hold), at either corner; the chip's
  tree must hold that. The least hold margin at a port after routing is in
  the level table (for example ``result``, whose output
  ``m_res_data[111]`` was left at 23.7 ps in a trial run because hold repair
  found no more room in its rows). The unit latency differs from level to
  level, and ``dfc_top`` has no level, so the insertion delay of the whole
  block has not been measured.
* The unit levels take the unit row of ``syn/dfc_top.sdc`` (625 ps) as the
  maximum delay of every port outside the block port groups. The stitched
  timing of the parents lists only paths with less than 312.5 ps to spare,
  and none of them crosses a unit port, so no budget file has been written
  from it.
* The layout's power figures are taken at the slow corner with the default
  switching activity, because no activity from simulation is read. They are
  not a measure of the power under traffic.
* The power grid of every layout level is the platform's own, which reaches
  the SRAM macros' M4 supply pins from M5. It has not been checked for opens
  or IR drop at the macros.

Update bus and lookup path
~~~~~~~~~~~~~~~~~~~~~~~~~~

* The unit models of the ``update`` testbench sit behind real register hops
  and take each op at its marker, but they apply it in the cycle they take
  it, not when the marker reaches their RAM. Only the wildcard model applies
  its op a cycle later, at its own marker. The meter model sees no headers,
  so meter reads are checked with full buckets and the time of the last
  configuration only. The mover check runs up to 16 rounds of crowded
  inserts until 20 inserts have gone through the mover. Seed 2 of the
  receive size needs seven rounds and reaches exactly 20, as seed 3 does in
  six.
* A request whose unit's marker comes less than four cycles after the
  previous transfer waits for that unit's next marker, 16 cycles later,
  because the next request reaches the hops four cycles after an accept.
  Ops to one unit are not slowed, but a burst row and its action write only
  fit into one update slot because the wcam takes its request a cycle early.
* Each stage hop registers the whole 2,048-bit response, of which only the
  exact table's 1,736 bits carry data. Synthesis is expected to remove the
  flops of constant bits, which has not been checked.
* The visibility query port has no register hop. The query address from the
  engine selects one of the segments' visibility words in the wcam before its
  output register, and the answer returns through the stage select of
  ``dfc_core`` to the engine's checks, so both directions cross the core in
  one cycle. The stitched timing of ``make synth`` on ``b2b2e2b`` gives no
  path between units less than 312.5 ps to spare, but that timing has no
  placed wires, and the path has not been timed in a layout of a core.
* The ``wcam`` testbench drives ``upd_early`` itself, one cycle ahead of
  ``upd``. In the stage it comes from the marker pipeline, and the wcam
  checker asserts that ``upd`` follows it.

Line and branch coverage
------------------------

``make coverage`` measures the lines and branches of every RTL file over the
whole suite. Its table and every uncovered or excluded line and branch, each
with its reason, are in ``doc/coverage_gaps.rst``, which the target generates.

* ``dfc_crc`` does not meet the 90% target, because it has no coverage point.
  It holds a constant function and continuous assignments only, and Verilator
  counts no line or branch in either.
* ``dfc_top`` does not meet the 90% target for the same reason. It holds
  instances and continuous assignments only.
* Verilator places no line or branch point on a continuous assignment, so
  logic written as ``assign`` statements (and the ``?:`` inside them) is not
  measured in any unit.
* A point counts as covered when any instance of its file reached it, so a
  line reached only in the transmit core also counts for every receive stage.
* The unit testbenches are built with loop unrolling limited to four
  iterations, because Verilator's default unrolling of the update testbench
  took more than 5.5 GB. The limit changes no behaviour.

Functional coverage not reached
-------------------------------

Two bins were reached by no top-level test in the run of ``make fcov`` on
commit e0cbc14, where all 110 runs of ``dv/top/tests.list`` passed.

* ``mover.moves.4``: no test builds a displacement path of exactly four moves,
  although the mover can make one. ``exact_fill`` on seed 1 now makes paths of
  one to three moves (12 of three), ``exact_paths`` plans paths of five, six
  and seven moves and ``exact_path8`` one of eight. An earlier run, on
  9088799, reached the bin. A planned path of four moves in ``exact_paths``
  would reach it.
* ``proto.v6.vxlan.v6.tcp``: no frame can reach it. Outer Ethernet, IPv6,
  UDP and VXLAN with the inner Ethernet and IPv6 headers take 124 bytes, so
  the inner TCP ports and flags always end past the 128-byte window and the
  TCP header is a parse error. ``proto_v6_vxlan`` sends such frames and checks
  the parse error and the inner fields that stay.

Failing tests
-------------

No test of ``make test`` fails. A test listed here as ``test: <name>/<seed>``
would still run, and ``make test`` would report it as a known failure rather
than failing.
