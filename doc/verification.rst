==========================
Rosalind-PPE verification
==========================

The top-level testbench (``dv/tb``) streams packets into ``rpe_top`` under
Verilator and compares every metadata block and status word with the
Python reference model (``dv/model``). The model reads CPL JSON graphs and
walks them as the reference flow chart does. A test-side script turns each
graph into register writes. Stimulus and expected values reach the
testbench through one file per test, described below.

Stimulus files
==============

The generator (``dv/model/gen_tests.py``) writes one file per top-level
test, ``build/tests/<test>.stim``, with one command per line. Fields are
separated by single spaces, and numbers are hexadecimal without ``0x``
unless the table below says otherwise. A line that starts with ``#`` is a
comment. The testbench runs the commands in order. Register commands wait
for their response, while a packet command only queues its packet for the
receive driver, which streams on its own. A register write that follows
packet commands is therefore issued while those packets are in flight.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - command
     - action
   * - ``M <knob> <value>``
     - Sets a driver knob from this line on, with a decimal value.
       ``seed`` reseeds the random source of the testbench, ``idle_pct``
       is the chance in percent of an idle cycle before each receive beat,
       ``bp_pct`` is the percentage of cycles with ``m_axis_tready`` low,
       and ``bp_mode`` (0 or 1) selects the receiver described under
       `Transmit monitor and scoreboard`_. ``rate_gbps`` paces the receive
       side with a token bucket (0 for no pacing). The bucket earns
       ``rate_gbps`` / 3.072 bytes per cycle, a segment costs its bytes and
       a packet start costs 20 more bytes of preamble and gap.
       ``count_alias`` is the percentage of end segments holding 128
       bytes whose count is sent as 0 or as 129 to 255 instead of 128
       (0 by default).
   * - ``W <addr> <data> <resp>``
     - AXI4-Lite write. ``resp`` is 0 (``OKAY``), 2 (``SLVERR``) or ``x``
       (not checked).
   * - ``R <addr> <data> <mask> <resp>``
     - AXI4-Lite read that checks ``(rdata & mask) == data`` and the
       response.
   * - ``U <addr> <data> <mask> <n>``
     - AXI4-Lite read repeated until ``(rdata & mask) == data``, at most
       ``n`` times (decimal), with every response ``OKAY``.
   * - ``T <addr> <data> <resp> <offset> <irq>``
     - AXI4-Lite write placed against the report cycle r of the next
       packets admitted after the command starts. r is their window close
       plus 49 cycles, so the link must not stall. The write takes effect
       in cycle r minus ``offset`` (decimal, may be negative), with both
       handshakes in that cycle, and must get the response ``resp``.
       ``irq`` is a string of eight 0 or 1 digits, the level of ``irq``
       expected in each cycle from three before the write to four after
       it.
   * - ``P <id> <port> <err> <seg> <hold> <bytes>``
     - Queues a packet. ``id`` is decimal, ``port`` is 0 to f, and ``err``
       1 sets the MAC error on its end. ``err`` ``o`` sends the packet
       without an end. Its length must then be a multiple of 128, and the
       next packet must take the next free segment at once, so that
       normalisation rule 2 closes it. ``seg`` forces the start segment
       (0 or 1, or 0 to 3 in the 800GbE build), and the segments of that
       beat before it stay idle. ``a`` takes the next free segment, which
       packs packets back to back. ``hold``
       is a decimal count of idle cycles inserted right after the packet's
       first beat, for the head gap and missing next beat cases, or
       ``n@b`` for n idle cycles after its beat b, where ``n@0`` inserts
       them after every beat of the packet. ``bytes`` are the packet
       bytes, byte 0 first.
   * - ``E <id> <length> <trunc> <md> <status> <l4> <iplen>``
     - Expected output of packet ``id``: its length in bytes on the
       transmit port (decimal), whether its end carries ``m_axis_ttrunc``
       (0 or 1), the metadata block as 256 hex digits and the status word
       as 96 hex digits, each byte 0 (bits 7:0) first, and its L4 check
       results as one hex digit (check 0 in bits 1:0, as on
       ``m_axis_tl4``), and its outer IP length result as one hex digit
       (0 to 3, as on ``m_axis_tiplen``). A packet can have
       one ``E`` line per epoch, differing in the status epoch bit and in
       content, and the testbench uses the line of the epoch it predicts
       (see `Latency and epochs`_). A packet without an ``E`` line is
       expected to be dropped.
   * - ``N <id> <epoch> <cut> <exception> <nodes> <ip4> <l4> <iplen>``
     - The walk behind the ``E`` line of packet ``id`` for that epoch, as
       the statistics counters see it. ``exception`` is the exception code
       and ``nodes`` the ids of the nodes processed up to the stop node,
       comma-separated, or ``-`` for none. ``cut`` is 0 for the packet as
       sent, and 128 or 256 (decimal) for the same packet cut by the skid
       FIFO after that many bytes. ``ip4`` is 1 when an IPv4 header check
       of the walk is bad, and ``l4`` and ``iplen`` the L4 results and the
       outer IP length result of the packet with that cut, coded as in the
       ``E`` line.
   * - ``C <id> <epoch> <cut> <md> <status> <l4> <iplen>``
     - Whole expected output of packet ``id`` in that epoch when the skid
       FIFO cuts it after ``cut`` bytes (decimal, 384 or more), coded as
       the ``E`` line. It is given for second pass traffic, where the cut
       changes the second window, and comes with an ``N`` line of the same
       cut.
   * - ``V <id> <epoch> <gre> <region0> <region1>``
     - Features of the same walk that the ports do not show, read only by
       the covergroups. ``gre`` is the C, K and S flags of the first GRE
       node passed, as a decimal value from 0 to 7 (C in bit 2), or ``-``.
       Each region is ``-`` or two decimal digits for the first two TLV
       regions: the length format (0 IPv6 options, 1 TCP options, 2
       Geneve options, 3 other) and the last TLV of the region (0 other,
       1 Pad1, 2 PadN, 3 end of list, 4 zero-length Geneve option, 5 a TLV
       error).
   * - ``H <id> <epoch> <areas> <depth>``
     - Hash features of the same walk for the covergroups, given only for a
       packet with a steering hash. ``areas`` has bit a set when an enabled
       field of the packet's profile reads area code a, and ``depth`` is the
       choosing node's depth (decimal) when a field reads the current frame,
       or ``-``.
   * - ``S <n>``
     - Waits until every queued packet has been sent, then ``n`` more
       cycles (decimal).
   * - ``D``
     - Waits until every expected packet has left the transmit port.
   * - ``Q <value>``
     - Waits as ``D`` and writes ``value`` to ``PASS_CTRL`` in the first
       cycle after the last transmit beat, with a read of ``PASS_STATUS``
       accepted in the same cycle. At least one packet must still be in
       flight when the command starts. Both handshakes must complete in
       that cycle, ``PASS_STATUS`` bit 0 must be set and the write must
       answer ``OKAY``. The log shows the write cycle and the last run of
       cycles with an admission in every cycle.
   * - ``J <n>``
     - Waits ``n`` cycles (decimal) while the driver goes on sending, to
       place the next command inside the traffic.
   * - ``Y <label>``
     - Waits as ``D``, then prints the rate of the packets sent since the
       previous ``Y`` (see `Rate tests`_) and fails unless all of them
       left.
   * - ``K``
     - Waits as ``D``, then 8 cycles, and checks every statistics counter
       as at the end of a test.
   * - ``I <level>``
     - Checks that ``irq`` is at ``level`` (0 or 1).
   * - ``B``
     - Queues one valid beat in which no segment belongs to a packet (a
       stray beat), sent when no packet is open.
   * - ``L <label>``
     - Labels the packets of the ``P`` commands that follow, up to the next
       ``L``. The label is the rest of the line, and ``latency_port``
       prints its latency table by label.
   * - ``Z <n>``
     - Holds ``rst_n`` low for exactly ``n`` clock edges (decimal, 1 or
       more) in the middle of the traffic, as described under `Commands
       and reset`_.

Skid FIFO load
--------------

The model does not predict drops, so no round of stimulus may fill the
64-beat skid FIFO. Before it writes a file, the generator bounds the FIFO
level of every round (``dv/model/skid_load.py``). A file with a round that
could overflow is not written, and ``gen_tests`` fails with a line that
names the test, the round, its knobs and its chance of overflow. The other
tests of the run are still written.

A round is the packets queued between two commands that wait for an empty
block (``D``, ``K``, ``Q``, ``Y`` or ``Z``). A knob line takes effect when
it is read, while the packets queued before it are still being sent, so the
knobs of a round are those in force at each of its commands that take cycles.
Where they differ, the round is checked with the most backpressure, the
fewest idle cycles, and a rate only when every command saw the same one.
Note that ``pass_validators`` and ``valid_ip_length`` set two knob sets in
a loop with no such command between them, so only the second set governs
their traffic.

The check packs the round into beats as the receive driver does, with the
holds, the random idle cycle before each beat and the token bucket, and
follows the chance of every FIFO level cycle by cycle. The FIFO is read in
every unstalled cycle in which it holds more than its newest entry, and a
write that finds 64 entries is dropped. No cycle stalls in the first L
cycles after the first write of a round, because no beat can have reached
the transmit port, and every later cycle stalls with chance ``bp_pct``.
Both rules make the level larger than the block's, because only a refused
valid beat stalls and only the newest entry of an open packet waits. A
round with both a rate and idle cycles is checked with the token bucket
alone. That leaves out the credit that an idle cycle earns for a later
beat, so such a round gets an estimate rather than a strict bound.

Backpressure drawn at random can hold any round back long enough to fill
the FIFO, so the level reported is one that the round exceeds with a chance
below 10\ :sup:`-6`. A round is refused when its chance of a write finding
the FIFO full is 10\ :sup:`-6` or more. A round without backpressure holds
at most two beats. Each test prints its worst round in ``gen_tests.log`` as
``<test>: skid FIFO at most <n> of 64 beats``.

``overflow``, ``csum_overflow`` and ``pass_gaps`` overflow the FIFO on
purpose in trials of their own that the testbench runs after the stimulus
(see `Directed tests`_). Their stimulus rounds are checked like every other
round, and their lines add that the trials are not checked. The traffic of
the other directed procedures is not checked either. No stimulus round is
meant to overflow.

The check first refused seven rounds of five tests that had passed in
simulation on their seeds: ``five_tuple`` (chance 0.03),
``pass_validators`` (0.16), two rounds of ``epochs`` (up to 0.0014), one
of ``csum_placement`` (0.0014 at the small configuration) and two of
``x4_pass_pairs`` (up to 0.004). Each now has more idle cycles under the
same backpressure, and ``five_tuple``, ``pass_validators``, ``epochs``,
``csum_placement``, ``small_five_tuple``, ``small_csum_placement``,
``x4s_five_tuple``, ``x4s_csum_placement`` and ``x4s_x4_pass_pairs`` pass
on the paced stimulus (``make test`` targets,
run one by one). The stimulus of ``make test``, of ``make regress`` at
seeds 1 to 3 and of ``make test-800g`` is then written whole, and the
check takes 3.2 CPU seconds over the 62 files of ``gen_tests``. The
largest bounds are given below.

.. list-table::
   :header-rows: 1
   :widths: 44 28 28

   * - stimulus
     - worst round
     - test
   * - ``gen_tests`` (``make test``)
     - 64 of 64 beats
     - ``csum_errors``, accepted at the limit
   * - ``make regress``, seeds 1 to 3
     - 49 of 64 beats
     - ``tlv_errors``
   * - ``SMALL_TESTS``
     - 29 of 64 beats
     - ``csum_placement``
   * - ``X4S_TESTS``
     - 48 of 64 beats
     - ``x4_pass_pairs``
   * - ``X4_TESTS`` (``make test-800g``)
     - 25 of 64 beats
     - ``five_tuple``

Top-level testbench
===================

The testbench (``dv/tb``) is plain SystemVerilog and runs under Verilator
with timing. ``tb_top`` instantiates ``rpe_top`` with its bound checkers,
a receive driver, a transmit monitor that also acts as the scoreboard, and
an AXI4-Lite master. Every input of the block changes on the falling clock
edge and every output is sampled on the rising edge. One build serves every
test, and ``+test=<name>`` selects ``build/tests/<name>.stim``.

.. code-block:: sh

   dv/tb/run_top.sh build            # once, into build/tb/obj
   dv/tb/run_top.sh five_tuple [seed [log name]]

The build uses ``--x-assign unique --x-initial unique --assert`` and the
RTL file lists ``rtl/rpe.f`` and ``rtl/rpe_checkers.f``. A run passes
``+verilator+rand+reset+2`` and ``+verilator+seed`` with the run's seed, so
every register without a reset starts from random values drawn from that
seed, writes ``build/tb/logs/<name>.log`` (or the log name given), and
fails unless its last line is
``TEST <name> PASS``. A failing run exits with status 1 and names its first
error on that line. ``+finish`` ends a passing run through ``$finish``
instead of a direct exit, which a coverage build needs to write its data.
A run prints its first 20 errors, or as many as ``+errors=<n>`` asks for.

Receive driver
--------------

The driver packs queued packets into beats as the stimulus asks. It starts
a packet in the next free segment unless the ``P`` command forces one, and
after the packet's beat that the ``P`` command names (its start beat unless
told otherwise) it inserts the ``hold`` idle cycles. Before
each beat it draws one idle cycle with probability ``idle_pct``. With
``rate_gbps`` set, a token bucket paces the beats, capped at 300 bytes of
credit per segment of a beat (600 bytes in the 400GbE build). A packet sent without an end leaves its last segment
without ``teop``, and a stray beat is a valid beat with neither start nor
end. Idle segments, the data of idle beats, the bytes past
a packet's end, and every sideband field that is not meaningful carry
random values. The bytes past an end are kept and compared on the transmit
side. A refused receive beat is held on the bus. ``s_axis_tready`` must be
high in every cycle out of reset except the first one after a reset.

Transmit monitor and scoreboard
-------------------------------

The monitor drives ``m_axis_tready`` low in ``bp_pct`` percent of cycles,
independent of ``m_axis_tvalid`` (``bp_mode 0``), or only raises it in a
cycle in which ``m_axis_tvalid`` is already high (``bp_mode 1``). It
checks that a refused beat stays valid and unchanged, that every valid
beat holds a segment of a packet, that segments without a start carry zero
metadata, status and port, that segments without an end carry a zero count,
MAC error, ``m_axis_tl4`` and ``m_axis_tiplen``, that an end count is 1 to 128, and that
``m_axis_ttrunc`` only appears on an end.

Packets are reassembled from start to end and matched in arrival order
with the packets sent that have an ``E`` line. For each packet the
monitor compares the port, the start segment, the length, the data, the
bytes past the end, ``m_axis_ttrunc`` (its count must then be 128), the
MAC error on the end, the metadata block and status word of the ``E``
line for the predicted epoch, and ``m_axis_tl4`` and ``m_axis_tiplen`` of
the end segment with the L4 and outer IP length results of that line. A
packet cut by a skid FIFO overflow inside its window takes these results
from the ``N`` line of its cut length, and one cut after its window keeps
the results of none and unverified and shows unverified for every other
check and for an outer IP length result other than none.

Latency and epochs
------------------

The monitor counts the cycles in which ``dut.advance`` is high. Each pulse
of ``dut.admit[s]`` is queued per segment. When a start beat in segment s
is first presented, it takes the oldest admission of that segment, which
pairs admissions with packets without any knowledge of drops. The latency
is the number of unstalled cycles after the admission cycle up to and
including that presentation, and every packet must show exactly L, taken
from ``LATENCY`` in ``rpe_pkg`` (52, or 22 in the small configuration), or
L2 when the second pass governs it. L2 is built in ``rpe_tb_pkg`` from the
terms of the specification (90, or 58 in the small configuration, at the
default ``HOLD_WAIT``). A ``PASS_CTRL`` write is recorded like a commit,
and a packet admitted in or after the cycle of an accepted write takes its
mode, because the block is empty when such a write is accepted. Each run
prints ``latency min <n> max <n> cycles`` for the packets with the second
pass off, which must not exceed 56, and the same line ending ``with the
second pass`` for the others. Each mode fails on its own when its minimum
and maximum differ.

A commit is recorded in cycle c, the cycle in which the later of its
address and data handshakes completes, and removed again if it is not
answered with ``OKAY``. A packet admitted in cycle a is predicted to carry
the epoch flipped once for every commit with c + 4 <= a.

Every accepted receive beat that holds a start is queued with its start
bits, and every cycle with ``dut.admit`` set must show exactly the start
bits of the oldest queued beat, which is then removed. All packets of one
start beat are therefore admitted in one cycle and share an epoch. A start
dropped by the skid FIFO cannot be told apart at the ports, so the check
stops for the rest of a run once a packet without an ``E`` line has been
sent or an overflow procedure has begun.

Commands and reset
------------------

Register commands choose at random (on the fixed seed) whether address and
data go together or in either order with gaps, and whether the response
ready waits. ``Z`` lowers ``rst_n`` right after a rising edge, so that it
is sampled low at exactly the given number of edges, which the testbench
counts and checks. A ``Z`` before the first command that takes a cycle
lengthens the reset at the start of the test instead. It discards the queued and expected packets (none of
them may leave afterwards), and issues the next command in the first cycle
with ``rst_n`` high. A register command at that point must
complete its handshakes within that cycle or the next. From the second
cycle of a reset on, ``s_axis_tready``, ``m_axis_tvalid``, every
AXI4-Lite ready and valid output and ``irq`` must be low, because outputs
of a synchronous reset follow one edge after it is sampled.

At the end of every test the testbench waits for all expected packets, runs
300 more cycles, and fails on any admission that never left. A watchdog
fails the run after 200,000 cycles without a handshake or a completed
command, or after 20,000,000 cycles in all.

Statistics
----------

The monitor keeps the totals that the statistics counters must hold. Every
packet that leaves adds one to ``PKT_IN`` and ``PKT_OUT``, and the walk of
its ``N`` line for the epoch it was matched with adds one to ``EXC`` of its
exception, to ``NODE`` of every node id in it, and to ``IP4_BAD`` when an
IPv4 header check is bad. Its expected L4 results add one to ``L4_BAD``
when a check is bad and to ``L4_UNVERIFIED`` when a check is unverified,
and its expected outer IP length result adds one to ``IP_LENGTH_BAD``
when it is bad. A packet cut inside its window by a skid FIFO overflow takes the walk of
its cut length, and so does a packet with a ``C`` line for its cut. A
packet whose expected status word carries the resumed flag adds one to
``RESUMED``, which is read in every test that writes ``PASS_CTRL``. Reset
clears the totals, and so does a write of 1 to ``STATS_CTRL``, which the
stimulus only issues on an idle link. At the end of every test, after the
checks above, the testbench reads ``PKT_IN``, ``PKT_OUT``, ``IP4_BAD``,
``L4_BAD``, ``L4_UNVERIFIED``, ``IP_LENGTH_BAD``, ``EXC[0]`` to ``EXC[15]`` and ``NODE[0]`` to
``NODE[63]``, each low word and then its high word, and compares the
48-bit values with the totals.

Rate tests
----------

``throughput`` prints ``throughput <n> packets in <cycles> cycles = <r>
Mpps at 384 MHz`` over the cycles from the first to the last accepted
receive beat, and the rate from the first beat in to the last beat out.
``linerate`` prints the offered rate, counting 20 bytes of preamble and
gap per packet. Both fail on any packet dropped or truncated, including a
nonzero ``RX_DROPPED`` or ``RX_TRUNCATED``. ``pass_throughput`` prints
one line per ``Y`` phase, with the packet rate and the offered rate over
the cycles from the phase's first to its last accepted receive beat, and
fails on the same drops and truncations.

Directed tests
--------------

Five tests run a generator file first and then a timing procedure that
the stimulus format cannot express. Their traffic consists of copies of
packets from that file, with their own ``E`` lines.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - test
     - stimulus read
     - procedure
   * - ``commit_offsets``
     - ``commit_offsets``, else ``commit``
     - Back-to-back traffic of packets that have an ``E`` line for both
       epochs, with a commit landing at a different point in each of 24
       trials, 20 of them with ``m_axis_tready`` held low for one to three
       cycles around the commit. Every admission at c to c+5 must be seen
       with and without a stall in the three unstalled cycles before it,
       and every packet must carry the predicted epoch. The offsets at
       which a start beat of packets in every segment was admitted are
       printed, and in the 800GbE build such a beat must be admitted at
       c+3 (the last admission in the old epoch) and at c+4.
   * - ``drain``
     - ``drain``, else ``commit``
     - After a commit on an idle link and under traffic, a membership
       command on root entry 7 that changes nothing, a second commit, or a
       read of ``EPOCH`` lands at each cycle c+1 to c+5. Writes must get
       ``SLVERR`` up to c+3, and also at c+4 and c+5 under traffic, and
       ``OKAY`` after that on an idle link. ``EPOCH`` must show the new
       epoch and the drain bit likewise. Under traffic the drain must end
       within 3 + L + 12 cycles of c. Offsets c+2 to c+5 must be reached.
   * - ``overflow``, ``csum_overflow``
     - ``overflow``, else ``random``, else ``five_tuple``, and
       ``csum_overflow`` for the second
     - Back-to-back traffic of at least eight distinct packets while
       ``m_axis_tready`` is held low for 70 to 73 cycles. Packets missing
       from the output are counted as dropped, and a packet ending early
       with ``m_axis_ttrunc`` as cut. Both counts must equal the growth of
       ``RX_DROPPED`` and ``RX_TRUNCATED``. A cut packet must hold a prefix
       of its data, and its status must show the truncated flag and its
       window length when the cut lies in its window. Every other packet
       must match its ``E`` line.
   * - ``stats``
     - ``stats``
     - Four trials of back-to-back traffic with a write of 1 to
       ``STATS_CTRL`` in cycle c while packets are in flight, with
       ``m_axis_tready`` low in 10 percent of cycles. ``PKT_IN`` must count
       the packets admitted after c and ``PKT_OUT`` those whose start
       segment left after c, and ``L4_BAD`` and ``L4_UNVERIFIED`` those
       whose end segment left after c. A packet admitted by c that left
       after c made its walk report in a cycle the ports do not show, so
       each ``EXC``, ``NODE`` and the ``IP4_BAD`` counter must lie between
       the count of the packets admitted after c and that count plus the
       packets in flight. A clear on an idle
       link and more traffic then precede the end-of-test check.

Seeds
=====

``SIM_SEED`` (default 1) selects the random streams of a run, and
``dv/model/gen_tests.py`` reads it from the environment or from
``--seed``. The randomized generator tests (``random``, ``overflow``, ``throughput``, ``linerate``,
``hold``, ``commit``, ``stats``, ``tlv_options``, ``tlv_errors``,
``random_pass``, ``random_valid``, and ``x4_hold`` and ``x4_pass_pairs`` of
the 800GbE build) draw
their stimulus from their own seed when ``SIM_SEED`` is 1, and from that
seed times 1,000,003 plus ``SIM_SEED`` otherwise. The seed is written to
the file's ``M seed`` line, so the testbench's idle beats, backpressure and
register handshake gaps follow it as well. ``commit_offsets`` and ``drain``
reuse the ``commit`` stimulus, so they change with it too. The ``overflow``
file holds the first 500 packets of ``random`` on the same seed, more than
its trials take from their pool. The other top-level tests are directed and keep their
fixed stimulus. ``reset_seed2`` is the ``reset`` test run again on seed 2
under its own name in ``make test``, so that reset is tested from two sets
of random initial values. Every unit testbench takes ``+seed=<n>`` and
``+verilator+seed+<n>`` from ``SIM_SEED`` and reseeds its random source
from its own seed plus n minus 1 (``unit_ingress`` keeps the Verilator
stream on seed 1 and reseeds with n otherwise). ``unit_parse_stage`` and
``unit_digest`` also pass the seed to their vector generators. Seed 1 keeps the streams of every test as they
were before the seed could be chosen, so a fixed seed gives the same run.

``make regress SEEDS="1 2 3 ..."`` runs ``random``, ``throughput``,
``linerate``, ``overflow``, ``hold``, ``commit_offsets``, ``stats``,
``tlv_options``, ``tlv_errors``, ``random_pass``, ``random_valid`` and
every unit testbench on each seed, ``JOBS`` at a time. The stimulus of a
seed is drawn into ``build/regress/seed_<n>/tests``, and each run's log is
written next to it. The randomized tests of the small 800GbE build
(``random``, ``random_pass``, ``overflow``, ``hold``, ``x4_hold``,
``commit_offsets``, ``stats``, ``x4_pass_pairs``, ``throughput`` and
``linerate``) run on each seed as well, on the testbench in
``build/x4s/top``, from stimulus drawn with ``RPE_CONFIG=small
RPE_SEGMENTS=4`` into ``build/regress/seed_<n>/x4s_tests``, and their logs
are named ``x4s_<test>``. The other tests of ``X4S_TESTS`` keep their
stimulus on every seed. ``REGRESS_TOP``, ``REGRESS_X4S`` and
``REGRESS_UNITS`` change the lists, and an empty list builds no testbench
for it.
The testbenches are built by the commands of ``make test`` into the same
folders, and Verilator skips a build whose sources and options match its
last one, so after ``make test`` nothing is compiled again. A unit with its
own ``Makefile`` runs through that file's ``sim`` target, with the plusargs
and vectors of ``make test`` and the seed of the run. Seed 1 therefore
repeats the ``make test`` run exactly. ``make regress`` must not run beside
``make test``, because both write ``build/unit``, ``build/top`` and
``build/x4s/top``, and it
must get the same ``VERILATOR_JOBS``, because a changed Verilator option
starts a new build. ``make test TEST_SEEDS="2 ..."`` runs the same runs in
the make of the test stage instead, where each unit is checked for a rebuild
only after its own test has run and each top-level run waits for the build
of its own testbench, and ``make regress-summary SEEDS="2 ..."`` then
prints their summary.

It prints one line per finished run and then the summary of
``dv/summarize.py`` over every run, each named ``seed_<n>/<test>``, which
ends with ``N passed, N failed``. A run passes only with a
``TEST <name> PASS`` line, no ``FAIL`` line and exit status 0. An entry of
``dv/known_failures.txt`` names either one run (``seed_7/random``) or a
test on every seed (``random``). A failing seed is kept with the known
issues of the README, never dropped from the list.

On release 1.5 (tree 4d858d8) the ten randomized tests of the small
800GbE build ran on seeds 1 to 20, through ``make regress SEEDS="1 ... 20"
REGRESS_TOP= REGRESS_UNITS=``, three at a time, in 13 min 46 s of
wall-clock time on a loaded machine, with 1,830 s of CPU time, of which
481 s went to the stimulus. The stimulus was drawn for every seed without a
failure in the generator or the model, and 199 of the 200 runs passed.
``x4s_overflow`` failed on seed 14 with ``no packet was cut by an
overflow``. In each of its four trials the first dropped beat starts a
packet in segment 0 behind one that ended in segment 3 of the beat before
(in the first trial packet 168, 90 bytes, at cycle 1364, behind packet 165),
so no packet is open when the beat is dropped and rule 3 of normalisation
cuts none. The 63 packets dropped whole match ``RX_DROPPED``, and
``RX_TRUNCATED`` stays at 0 as predicted. The testbench asks for a cut
whenever its pool holds a packet over 256 bytes, which the placement of
the freeze does not ensure, so the fault lies in the testbench check and
the run is listed in ``dv/known_failures.txt``. The beat placement was read
from a copy of the testbench with trace lines in its driver and monitor.
On seed 2, the seed of CI, the ten runs and their stimulus took 102 s and
114 s of CPU time in two runs of ``make regress SEEDS=2 REGRESS_TOP=
REGRESS_UNITS=``, 25 s and 27 s of it for the stimulus. No CI run with them
has been timed.

On release 1.4 (tree 64e5f5f) the 17 unit testbenches ran on seeds 1 to
20, through ``make`` of the ``regress`` run logs with ``SEEDS="1 ... 20"
REGRESS_TOP=``, two at a time, in 836 s of wall-clock time with the unit
builds. 300 of the 340 runs passed. ``unit_cfg`` and ``unit_digest``
failed on every seed because their stimulus writes match and root entries
that name an IP validator without its own checksum kind, which the table
commands now refuse. Both passed on seed 2 on the tree before that
refusal. ``unit_csum_window`` passed on all 20 seeds and now draws
second-pass packets on until 40 are good with their addresses before the
base, which took up to 2,443 more packets (seed 20) and left 40 as the
smallest count.

On release 1.3 the unit testbenches of ``make regress`` ran on seeds 1 and
3 to 20, 304 runs in all. 299 passed, and ``unit_csum_window`` failed on
seeds 5, 6, 16, 19 and 20 with no mismatch of a result. Its stimulus there
drew 29 to 39 second-pass packets that are good with their addresses
before the base, under the testbench's own floor of 40, so the runs were
listed in ``dv/known_failures.txt``. The unit builds took 35 min of
wall-clock time (18.6 min of user CPU time), and the runs 30 min for
seeds 1 and 3 to 10 and 12 min for seeds 11 to 20, at most two jobs at a
time on the loaded build machine. The stimulus of the top-level runs was drawn for
seeds 1 and 3 to 20 without a failure in the generator or the model. The
top-level runs were then made on seeds 3, 4 and 5 only, with
``make regress SEEDS="3 4 5" REGRESS_UNITS=`` on the testbench of the
final clean-clone run, and all 30 passed, ``random_pass`` on each seed
among them. Seed 2 passed 26 of 26 runs in that clean-clone run. An
earlier count on release 1.3 had seed 2 passing 23 of 23 runs (the
randomized top-level tests and every unit testbench).

On the final release 1.3 tree the ten top-level randomized tests ran on
seeds 6 to 20 (``make`` of the ``regress`` run logs with ``SEEDS="6 ... 20"
REGRESS_UNITS=``, on the top-level testbench of a clean-clone build of the
same RTL), three at a time beside a coverage run and the proofs. All 150
runs passed, ``random_pass`` with the second pass on among them. Three
runs of seed 13 (``linerate``, ``overflow`` and ``commit_offsets``) were
ended by a stray signal in the first attempt and passed when made again
on the same testbench.

Release 1.2 passed 20 of 20 runs on seed 2, and its randomized tests ran
on seeds 1 and 2 only. On release 1.0, 340 runs passed on seeds 1 to 20,
each seed running ``random``, ``throughput``, ``linerate``, ``overflow``,
``hold``, ``commit_offsets``, ``stats`` and the ten unit testbenches of
that release. ``unit_parse_stage`` had failed on seeds 5 and 10 through a
fault of its testbench, which is fixed, and it and ``unit_digest``, whose
vectors now follow the seed, passed on all 20 seeds when run again.

Small configuration
===================

``make test-small`` runs the ``five_tuple`` test on the small
configuration (two stages, four entries per stage, 16-byte TLV regions,
L = 21). The generator and the model run with ``RPE_CONFIG=small``, so
their stage count, table sizes, ``PARAMS`` value and TLV region limit are
those of the build. With two stages every walk of the tuple parser ends
after IPv4 with ``HEADER_LIMIT`` or ``NO_TRANSITION``, and the model
predicts exactly that. The testbench is built with
``+define+RPE_CONFIG_SMALL``, which also sets its latency figure to 21.

``make test`` runs each test of ``SMALL_TESTS`` (``five_tuple``,
``pass_gaps``, ``csum_placement`` and ``latency_port``) on the small
configuration as ``small_<test>``, from its own build in
``build/small/top`` and its own stimulus in ``build/small/tests``. Every
mutant row with a top-level test names one of these, so the mutant copy
needs no full-size top-level build.
The rows m021, m024, m152, m153, m212 and m213, in ``rpe_match_bank``,
``rpe_lane`` and ``rpe_top``, name ``small_five_tuple``. In that test m021
fails on the status words of lane 1, m153 on the staging words read back
after ``READ`` while the tables are loaded, m213 on the statistics
counters, and m024, m152 and m212 on the bound checkers
(``rpe_parse_stage_checker``, ``rpe_lane_checker`` and
``rpe_cfg_checker``).

800GbE build
============

The testbench takes ``SEGMENTS`` from ``rpe_pkg``, so one set of sources
builds for two and for four segments per beat. The port widths, the
driver's segment loop and its random idle data, the monitor's admission
queues and per-segment sideband checks, and the segment and lane bins of
the covergroups all follow it. ``dv/tb/run_top.sh`` adds
``+define+RPE_CONFIG_800G`` when ``RPE_SEGMENTS`` is 4, and the generator
reads the same variable. At two segments the testbench draws the same
random streams as before, so every 400GbE test runs exactly as it did.

``make test`` builds the small 800GbE testbench (``RPE_CONFIG=small
RPE_SEGMENTS=4``) into ``build/x4s/top``, draws its stimulus into
``build/x4s/tests`` and runs each test of ``X4S_TESTS`` as ``x4s_<test>``,
so CI runs them. The latency figure is that of the small configuration.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - test
     - what it covers
   * - ``x4s_five_tuple``
     - the tuple parser on TCP and UDP in every segment
   * - ``x4s_random``, ``x4s_random_pass``
     - random graphs and packets packed back to back from every segment,
       with the second pass off and on
   * - ``x4s_overflow``
     - the overflow procedure of `Directed tests`_ on four segments
   * - ``x4s_hold``
     - ``hold`` with the packets that wait for their next beat starting in
       segment 3, at every wait up to ``HOLD_WAIT`` - 1
   * - ``x4s_x4_hold``
     - packets starting in segment 3 at every wait from 0 to ``HOLD_WAIT``
       + 1 and at 30 cycles, alone in their beat and behind three packets,
       and starts in every segment one cycle short of the wait and at it
   * - ``x4s_commit_offsets``
     - commits at c to c+5 with start beats of four packets admitted at
       c+3 and c+4
   * - ``x4s_csum_layers``, ``x4s_csum_jumbo``, ``x4s_csum_placement``,
       ``x4s_csum_errors``, ``x4s_csum_overflow``
     - the checksum tests with up to four ends in one beat
   * - ``x4s_x4_pass_pairs``
     - with the second pass on, packets that both resume in segments 0
       and 3 of one beat, and 1,800 back-to-back frames of 300 to 600
       bytes that all resume and start in every segment (design review
       finding 19)
   * - ``x4s_stats``
     - the clear under traffic of `Directed tests`_
   * - ``x4s_parity``, ``x4s_parity_capture``, ``x4s_par_clear``
     - the parity tests on graph ``gre_small``, with bad entries in the
       root table, at stages 0 and 1 and in the flag-field and TLV
       profiles, met in every segment, and reports from all four lanes in
       one cycle
   * - ``x4s_throughput``
     - 40,000 back-to-back 64-byte frames at four per clock, no drop
   * - ``x4s_linerate``
     - 5,000 frames of 64 to 9,216 bytes offered at 800 Gb/s, no drop
   * - ``x4s_reset_short``, ``x4s_pass_switch``
     - ``reset_short`` and ``pass_switch`` at four segments, so that
       ``x4s_pass_switch`` has four packets in every beat

Seven unit testbenches run at four segments in ``make test``. Each
directory ending in ``_800g`` holds a ``files.f`` that begins with
``+define+RPE_CONFIG_800G`` and a top module that instantiates the 400GbE
testbench of its unit, so both builds check against the same reference
code.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - test
     - testbench and build
   * - ``unit_cfg_800g``, ``unit_csum_check_800g``,
       ``unit_deep_capture_800g``, ``unit_egress_800g``,
       ``unit_ingress_800g``
     - the testbench of the same name, at full size
   * - ``unit_stats_800g``
     - ``tb_stats`` with four reports and four packets per cycle
   * - ``unit_csum_check_small_800g``
     - ``tb_csum_check`` at the small configuration (``RPE_CONFIG_SMALL``)

At the small configuration the delay line is 64 rows deep and has a single
bank, as in the small 800GbE top-level build. ``unit_csum_check_small_800g``
builds it that way. ``tb_egress`` sets a second-pass latency of 90 cycles,
which gives two banks at either configuration.

``make test-800g`` builds the full-size 800GbE testbench into
``build/x4/top`` and runs ``X4_TESTS`` from stimulus drawn with
``RPE_SEGMENTS=4``, printing the latency, rate and packet lines of each.
Besides ``five_tuple``, ``random``, ``throughput``, ``linerate`` and
``latency_port`` it runs the five checksum tests and ``x4_pass_pairs``,
which at full size load the ``csum`` and ``bounds`` graphs in place of
the small stand-ins, so TCP and UDP checksums are checked over four
segments with up to four ends in one beat. It is not part of CI because
its testbench build costs more CPU time than CI has. Every test but
``latency_port``, which it did not yet hold, passed on tree 58d2513,
whose RTL and testbench equal those of release 1.5, with the testbench
built in 1,175 s at two compiler jobs beside other builds.

.. list-table::
   :header-rows: 1
   :widths: 22 16 14 48

   * - test
     - packets in and out
     - latency
     - other figures
   * - ``five_tuple``
     - 240, 240
     - 52
     -
   * - ``random``
     - 3,000, 3,000
     - 52
     -
   * - ``throughput``
     - 40,000, 40,000
     - 52
     - 40,000 packets in 10,000 cycles (1,536.0 Mpps), no drop
   * - ``linerate``
     - 5,000, 5,000
     - 52
     - offered at 800.2 Gb/s in 20,580 cycles, no drop
   * - ``csum_layers``
     - 182, 182
     - 52
     -
   * - ``csum_jumbo``
     - 246, 246
     - 52
     -
   * - ``csum_placement``
     - 762, 762
     - 52
     - 12 groups of four packets ending in one beat
   * - ``csum_errors``
     - 87, 87
     - 52
     - 20 packets leave with ``m_axis_ttrunc``
   * - ``csum_overflow``
     - 582, 552
     - 52
     - 30 packets dropped and 4 cut by the overflows, equal to the growth
       of ``RX_DROPPED`` and ``RX_TRUNCATED``
   * - ``x4_pass_pairs``
     - 2,440, 2,440
     - 90 (second pass)
     - 2,285 packets resumed (``RESUMED``)

Every run compared each metadata block, status word, ``m_axis_tl4`` and
``m_axis_tiplen`` result and the statistics counters with the model, and
every latency showed a maximum minus minimum of 0.

``make macro-test MACRO_SEGMENTS=4`` builds the 800GbE top on the ASAP7
macro path into ``build/macro-800g`` and runs ``five_tuple`` and
``x4_pass_pairs``. Its RAM list holds the 13 RAMs of the four-segment top
under their generate names, and each is checked by name as in the 400GbE
run:

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - RAM
     - instances
     - macros each
   * - ``u_ingress.u_fifo.u_ram``
     - 1
     - 64
   * - ``u_ingress.g_deep[0:1].u_deep.u_ram_a``, ``u_ram_b``
     - 4
     - 16
   * - ``u_egress.u_line.g_bank[0:1].u_ram``
     - 2
     - 64
   * - ``u_egress.u_line.g_bank[0:1].u_sum_ram``
     - 2
     - 1
   * - ``g_lane[0:3].u_lane_delay.g_section[0].g_ring.u_ram``
     - 4
     - 26

On tree 12a03af the RAM check found all 13 RAMs by name, 362 macro
columns in all, and no other macro RAM. ``five_tuple`` (240 packets,
latency 52) and ``x4_pass_pairs`` with the second pass on (2,440 packets,
latency 90) passed, every packet and counter as the model gives it. One
compiler job of that build was stopped by the machine's memory limit, so
the compiler step of ``dv/tb/run_top.sh`` was finished by hand in the same
folder, and the RAM check and both tests were then run with the commands
of the target.

Proofs
======

``make formal`` runs every ``dv/formal/<proof>/<name>.sby`` with
SymbiYosys, each from its own folder into ``build/formal``, and each task of
a file as its own run, ``FORMAL_JOBS`` (2) runs at a time. It prints one
line per run with its result, its depth (or ``unbounded`` and the induction
depth), and its wall-clock time, and at the end the number of runs that
passed and the time of the whole target. A failed or undecided run, a
missing tool and a run past ``FORMAL_TIMEOUT`` (900 s) or
``FORMAL_MEMORY_KB`` (6 GB) all fail the target. Every run has the same
limit. The proofs build the small configuration (``-DRPE_CONFIG_SMALL``),
except ``bounds/window`` and ``ingress/full_head``, which build the ingress
at its full size.
Their properties are written as immediate assertions or as one-expression
``assert property``, which is what Yosys reads. The concurrent form of each
property is in the bound checkers in ``rtl/``, which run in every
top-level or unit test. ``a_flag_length``, ``a_slot_in_held`` and
``a_slot_out_held``, and the flag sizes in ``a_header_past_window`` and
``a_passed_inside_window``, which the bound checker now takes from the
window and the node's flag profile, came with the header carry lemmas and
have not yet been run in a top-level test. ``a_table_rises`` and
``a_collect_input`` of the TLV checker pass in ``unit_tlv``.

The framing, epoch and minimum-length proofs are bounded checks of a
harness around whole units. The window and full-window head proofs are
unbounded proofs by induction of depth 2 (SymbiYosys ``mode prove``) of the
whole ingress, with their inductive invariants written out as assertions. The header and
TLV proofs are split into lemmas. A cycle lemma covers one pipeline cycle:
the registers in front of its cycle are left free, constrained only by the lemma's assumptions, and
the lemma asserts what the cycle's combinational logic makes of them. It is
checked in the first cycle of a run of depth 1. No register of the design
has an initial value, so in that cycle every register holds a free value,
and the check covers every value the registers can hold. A cycle lemma
therefore holds in every cycle, although ``make formal`` reports it as
bounded at depth 1.

A carry lemma closes the gap between two cycle lemmas. It starts from free
registers that hold what the next cycle's lemma assumes, with the
combinational outputs in front of those registers cut free (Yosys
``cutpoint``) and constrained to what the lemma of their own cycle
asserts, and it checks that after one clock edge, with any ``advance`` and
any reset, the registers hold the assumption again. A reset clears every
valid bit, and every assumption either holds for the cleared bits or is
stated for valid slots only, so each assumption holds after reset and, by
the carry lemma, in every later cycle. A carry lemma is a run of depth 2. Values that the lemmas compare
with the specification (the window byte at a probe, the node's header and
flag lengths) are computed once by the lemma checker and taken with the
node into its own registers on the same ``advance``, and the carry lemma
checks that the node's registers still equal the node those values were
computed for. An induction step adds nothing to these checks and made the
runs several times longer, so it is not run.

.. list-table::
   :header-rows: 1
   :widths: 14 32 24 10 8 12

   * - proof
     - property
     - assumes
     - run
     - time
     - concurrent form
   * - ``frame/order``
     - every start segment leaves as the next packet in arrival order, so
       none is lost, repeated or reordered, and nothing leaves that has not
       arrived
     - harness below, no whole-packet drop
     - bounded, 30 cycles
     - 221 s
     - ``a_start_is_due_packet``, ``a_start_once``,
       ``a_admission_leaves``
   * - ``frame/latency``
     - the start beat of a freely chosen admission is first presented
       exactly L (22 at this size) unstalled cycles after its window
       close, with ``m_axis_tready`` free, and every admission is its
       start beat entering the delay line
     - harness below
     - bounded, 28 cycles
     - 208 s
     - ``a_start_at_latency``, ``a_admission_leaves``
   * - ``frame/order_pass``
     - as ``frame/order``, with the second pass switched on through one
       ``PASS_CTRL`` write before the first beat
     - as ``frame/order``, and traffic waits for the mode
     - bounded, 40 cycles
     - 308 s
     - as ``frame/order``
   * - ``frame/latency_pass``
     - the start beat of a freely chosen admission is first presented
       exactly L2 (31 at this size) unstalled cycles after its window
       close, with the second pass switched on through one ``PASS_CTRL``
       write before the first beat and ``m_axis_tready`` free
     - as ``frame/order_pass``, with free beats at the delay line entry
     - bounded, 50 cycles
     - 727 s
     - ``a_start_at_latency``, ``a_admission_leaves``
   * - ``epoch/epoch``
     - a table store never changes an entry, or its membership or parity,
       for an epoch that has packets in the lanes, admits packets or is the
       register's active epoch, across commits and table commands
     - harness below
     - bounded, 16 cycles
     - 41 s
     - ``a_epoch_entry_stable``
   * - ``bounds/minimum``
     - a node whose minimum length passes the window of a packet not held
       whole ends the walk with ``TRUNCATED`` and writes nothing, and one
       of a packet held whole gets ``LENGTH``
     - harness below
     - bounded, 6 cycles
     - 11 s
     - ``a_minimum_past_window``, ``a_whole_minimum_length``
   * - ``bounds/window``
     - every valid head that leaves the ingress has a window length of at
       most 256, and every segment count held in the skid FIFO is at most
       128
     - free inputs, see `Header bound`_
     - unbounded, induction depth 2
     - 8 s
     - none
   * - ``ingress/full_head``
     - the two heads that the ingress hands to lanes 0 and 1 in one cycle
       are never both valid with the full-window flag (``full``, the packet
       extends past its 256-byte window)
     - free inputs, see `Full-window heads`_
     - unbounded, induction depth 2
     - 7 s
     - ``a_one_full_head``
   * - ``bounds/header``, task ``entry``
     - the slot that the lane builds from a head holds what stage 0
       assumes of its input slot: a window length of at most 256, a
       running cursor inside it, no TLV region and no handover
     - the head's window length is at most 256, as ``bounds/window``
       proves
     - cycle, depth 1
     - 5 s
     - ``a_slot_in_held``
   * - ``bounds/header``, task ``view``
     - stage cycle 1: every view byte is the window byte at the cursor plus
       its index, or zero at and past byte 256, and the mask shift is the
       index of the lowest set bit of ``len_mask``
     - nothing
     - cycle, depth 1
     - 62 s
     - none
   * - ``bounds/header``, task ``carry_1``
     - the cycle 1 registers hold the node, a running flag that matches it,
       its mask shift and the window byte at the probe
     - slot in as below, ``view`` lemma
     - carry, depth 2
     - 293 s
     - none
   * - ``bounds/header``, task ``length``
     - stage cycle 2: the partial products and the saturation flag give the
       header length of the length function on the view (a saturated
       product stands for a length of at least 512 and below 2\ :sup:`40`),
       and the sum terms and the minimum check match the node's cursor,
       minimum, window length and ``tlv_off``
     - the mask shift
     - cycle, depth 1
     - 107 s
     - none
   * - ``bounds/header``, task ``flags``
     - stage cycle 2: the carry-save pair of flag sizes adds up, without a
       dropped carry, to the sizes of the flags present in the flags word,
       and to zero for a node without flag fields
     - nothing
     - cycle, depth 1
     - 97 s
     - ``a_flag_length``
   * - ``bounds/header``, task ``carry_2``
     - the cycle 2 registers hold the node, the terms above and the
       header and flag lengths of the specification for that node
     - ``carry_1`` invariant, ``length`` and ``flags`` lemmas
     - carry, depth 2
     - 240 s
     - none
   * - ``bounds/header``, task ``sums``
     - stage cycle 3: every carry-save sum of the node checks equals the
       plain sum of the same terms, modulo 2\ :sup:`15`
     - nothing
     - cycle, depth 1
     - 15 s
     - none
   * - ``bounds/header``, tasks ``checks_bound``, ``checks_handover``,
       ``checks_region`` and ``checks_slot``, and the same four ending in
       ``_last``
     - stage cycle 3, with the second pass off or on: a node whose minimum,
       or whose header (flag fields included) once the length function has
       passed, ends past the window is handed over exactly when the mode
       is on, the packet has the full-window flag, is not held whole and
       has no head gap, and no profile check failed. A handed-over node
       changes nothing in the slot but the running and resumed flags and
       the resume stage. Every other such node ends the walk with
       ``PARITY``, ``CONFIG``, or else ``LENGTH`` for a packet held whole
       and ``TRUNCATED`` otherwise (``checks_bound``). No other node hands
       over, a node that passes read nothing past the window, and a slot
       not walked leaves unchanged (``checks_handover``). A TLV region runs
       from at or after the cursor to the header end (``checks_region``).
       The slot leaves as the next stage assumes it (``checks_slot``).
     - ``carry_2`` invariant, ``sums`` lemma
     - cycle, depth 1
     - 23 s, 55 s, 14 s, 61 s, and 28 s, 130 s, 18 s, 44 s
     - ``a_header_past_window``, ``a_minimum_past_window``,
       ``a_past_window_handover``, ``a_handover_only_past_window``,
       ``a_handover_keeps_slot``, ``a_pass_through``,
       ``a_passed_inside_window``, ``a_slot_out_held``
   * - ``bounds/header``, tasks ``carry_out`` and ``carry_out_last``
     - the slot register leaving the stage holds what the next stage
       assumes of the slot it takes in
     - ``checks_slot`` lemma
     - carry, depth 2
     - 10 s, 8 s
     - ``a_slot_out_held``
   * - ``bounds/second``, task ``entry``
     - the handover builds every entry slot of the second-pass lane as its
       stage 0 assumes it: a second window length of at most 256, a
       running cursor of 0 and no TLV region from the resume stage on
     - the wait output is a handed-over slot as ``bounds/header``
       ``checks_slot_last`` and ``carry_out_last`` leave it
     - carry, depth 2
     - 9 s
     - ``a_slot_in_held``
   * - ``bounds/second``, tasks ``view``, ``length``, ``flags``,
       ``carry_1`` and ``carry_2``
     - as the ``bounds/header`` tasks of the same names, on a stage of the
       second-pass lane against the second window, with a slot walked
       only from its resume stage on
     - as in ``bounds/header``: the input slot of stage 0 as ``entry``
       builds it, and of stage 1 as ``carry_out`` leaves it, with the
       ``view``, ``length`` and ``flags`` lemmas of this file
     - cycle, depth 1, and carry, depth 2
     - 98 s, 151 s, 124 s, 167 s, 141 s
     - none
   * - ``bounds/second``, tasks ``checks_bound``, ``checks_handover``,
       ``checks_region`` and ``checks_slot``, and the same four ending in
       ``_last``
     - stage cycle 3 of the second-pass lane: a node whose minimum or
       header ends past the second window ends the walk with ``PARITY``,
       ``CONFIG``, or else ``LENGTH`` when the packet is held whole in the
       second window and ``TRUNCATED`` otherwise (``checks_bound``). No
       node hands over, a node that passes read nothing past the second
       window, and a stage below the resume stage leaves the slot unchanged
       (``checks_handover``).
       Regions and the leaving slot as in ``bounds/header``.
     - ``carry_2`` invariant, ``sums`` lemma of ``bounds/header``
     - cycle, depth 1
     - 26 s, 24 s, 15 s, 51 s, and 29 s, 20 s, 13 s, 33 s
     - ``a_header_past_window``, ``a_minimum_past_window``,
       ``a_whole_minimum_length``, ``a_resume_kept``, ``a_pass_through``,
       ``a_passed_inside_window``, ``a_slot_out_held``
   * - ``bounds/second``, tasks ``carry_out`` and ``carry_out_last``
     - as in ``bounds/header``, for the second-pass lane
     - ``checks_slot`` lemma
     - carry, depth 2
     - 6 s, 6 s
     - ``a_slot_out_held``
   * - ``tlv/tlv``, task ``feed``
     - the lane tail hands each engine a region of 1 to 16 bytes
     - the slot leaves the last stage as ``checks_slot`` gives it
     - cycle, depth 1
     - 7 s
     - ``a_region_size``
   * - ``tlv/tlv``, task ``fetch``
     - cycle 1: the fetched bytes are the window bytes from the region
       offset (zero at and past byte 256), and the region end, header
       size, minimum, count limit and per-entry source ends are those of
       the specification
     - a region of at most 16 bytes
     - cycle, depth 1
     - 5 s
     - none
   * - ``tlv/tlv``, tasks ``position_0``, ``position_4``, ``position_8``
       and ``position_12``
     - cycle 2: the failure flag and record of every position, and its
       next position when it does not fail, are one step of the serial walk
       of the interface specification from that position, and the table
       rises (every pointer moves forward or to the terminal). A record
       reads only bytes of its own TLV, and a failing TLV makes no record.
       Each task checks four positions, because the solver takes far
       longer on all sixteen at once.
     - the cycle 1 fields as ``fetch`` gives them
     - cycle, depth 1
     - 21 s, 23 s, 17 s, 18 s
     - ``a_starts_in_region``, ``a_record_fields``, ``a_record_source``
   * - ``tlv/tlv``, task ``step_2``
     - cycle 3: the table is four serial steps of the position table and
       rises, and the reached set holds the positions met in the walk's
       first four steps
     - a rising table
     - cycle, depth 1
     - 12 s
     - ``a_table_rises``
   * - ``tlv/tlv``, task ``step_8``
     - cycle 4: the table is four serial steps of the table taken in and
       rises, and the reached set is the set taken in widened by one step
       of that table and then by two
     - a rising table
     - cycle, depth 1
     - 48 s
     - ``a_table_rises``
   * - ``tlv/tlv``, task ``step_32``
     - cycle 5: the reached set is widened in the same way
     - a rising table
     - cycle, depth 1
     - 4 s
     - none
   * - ``tlv/tlv``, task ``collect``
     - cycle 6: starts and exception are those of a walk over the reached
       positions in region order that stops at the first failing TLV or at
       the count limit
     - a count limit of 1 to 16
     - cycle, depth 1
     - 7 s
     - ``a_exc_code``, ``a_limit``, ``a_collect_input``
   * - ``tlv/tlv``, task ``records``
     - cycle 6: the record in an output slot chosen freely by the solver is
       the one that walk gives that slot
     - as ``collect``, and no record at a failing TLV
     - cycle, depth 1
     - 39 s
     - ``a_record_rank``
   * - ``tlv/tlv``, task ``carry``
     - the registers of cycles 1 to 5 hold what the lemmas of cycles 2 to
       6 assume: the fetched fields and the window byte at the probe, a
       rising table, a count limit of 1 to 16 and no record at a failing
       TLV
     - a region of 1 to 16 bytes, ``fetch``, ``position``, ``step_2`` and
       ``step_8`` lemmas
     - carry, depth 2
     - 4 s
     - ``a_region_length``, ``a_table_rises``, ``a_collect_input``
   * - ``tlv/tlv``, task ``walk``
     - the reached set of cycle 5 holds exactly the positions of the walk
       along the position table that cycle 2 held for the same region, and
       the registers of cycles 3 and 4 hold that table moved 4 and 16 steps
       with the first 4 and 16 positions of its walk
     - ``carry`` invariants, ``step_2``, ``step_8`` and ``step_32``
       lemmas
     - carry, depth 2
     - 60 s
     - none
   * - ``tlv/tlv``, task ``timing``
     - no result leaves before the first region taken after reset, and
       that region leaves exactly six advancing cycles after it was taken
     - a region of 1 to 16 bytes
     - bounded, 8 cycles
     - 12 s
     - ``a_latency``, ``a_idle_zero``
   * - ``tlv/tlv``, task ``cover``
     - a result with each exception code is reached, and one held through
       a stall
     - a region of 1 to 16 bytes
     - cover, 8 cycles
     - 19 s
     - none

Every run uses smtbmc with yices except ``step_32`` and ``walk``, which
use bitwuzla, and ``frame/latency_pass``, which uses ``abc bmc3`` for the
reason given with the ``frame`` harness below. Yices did not finish ``step_32`` in 10 minutes, and bitwuzla
takes seconds. A ``walk`` run with yices was stopped undecided after
636 s, and bitwuzla passed it in 251 s of wall-clock time and 136 s of
processor time.

The times in the table are from one ``make formal`` run of the design
with the second pass, before the header lemmas of the second pass, in
which all 36 runs passed in 570 s (the ``_pass`` runs were added later),
two at a time, on a machine shared with other builds at a load average of
about 20. A later run of every proof, ``bounds/second`` and
``frame/latency_pass`` included, on the tree before the last change to the
checksum check and the bound checker, passed all 56 runs in 1,992 s, three
at a time at a load average of about 15, with ``frame/latency_pass`` the
longest at 727 s. On the release 1.4 tree (commit 4db37b5), whose parse
stage holds the validators, all 56 runs passed in 719 s, two at a time at a
load average of about 2, with ``frame/order_pass`` the longest at 184 s and
``frame/latency_pass`` at 175 s. The target printed ``bounded, depth 30``
for ``frame/order``, 28 for ``frame/latency``, 40 for ``frame/order_pass``,
50 for ``frame/latency_pass``, 16 for ``epoch/epoch``, 6 for
``bounds/minimum`` and 8 for the TLV ``timing`` task (``cover, depth 8``
for ``cover``), ``bounded, depth 1`` for every cycle lemma and ``bounded,
depth 2`` for every carry lemma, and ``unbounded, induction depth 2`` for
``bounds/window`` and ``ingress/full_head``. The header and minimum
harnesses leave the descriptor's validator and checksum kind free, so
these runs also cover descriptors that a table command refuses. No lemma
states what the validators read or decide. The ``bounds/header`` and ``bounds/second`` times are from a later
run of ``make formal`` with ``FORMAL_SBY`` set to those two files, in
which all 33 runs passed in 1,065 s at a load average of 15 to 26. Earlier runs under heavier load took several times as long
(``records`` 795 s, ``carry_2`` 731 s), and runs at a load average of
about 50 with the memory full reached the 900 s limit, so the times vary
widely with the load. The three ``checks`` lemmas, run as one task with
the carry-save sums in place, reached the 900 s limit.

Before the cuts described below, the framing proofs spent nearly all
their time in Yosys. On release 1.2 a ``make formal`` run stopped both at
the 900 s limit while Yosys was still preparing the model, and ``sby``
alone, two at a time on an otherwise idle machine, passed
``frame/latency`` in 1,068 s and ``frame/order`` in 1,092 s. Preparing
the order harness of that release without the cuts, under a load average
of about 20, took 630 s, of which the two ``splitcells`` passes took
349 s and ``read_slang`` 99 s. With the cuts the steps after
``read_slang`` took 13 s, and both preparations gave a model of 3,428
register bits and the same two memories. In the run of the table, Yosys
spent 137 s of each framing run in ``read_slang`` and about 30 s in the
other steps, and the solver took 21 s (``frame/order``) and 10 s
(``frame/latency``). On release 1.2, ``bounds/minimum`` failed in a
``make formal`` run at step 5 with both a hash profile's good bit and its
membership low, because the profile checks come before the bounds and
the harness did not yet assume them to pass. With that assumption it
passes.

Two copies made for the purpose fail where they should, so neither
proof holds vacuously: a design whose normalisation
keeps counts above 128 fails ``bounds/window`` (a bounded run of 8 cycles
stores such a count in the FIFO), and a ``walk`` lemma that asks for one
position fewer than the whole walk fails in 97 s.

The bounded harnesses abstract the design as follows.

- ``frame``: the whole ``rpe_top`` at the small sizes, with
  ``SKID_DEPTH`` 4 and ``HOLD_WAIT`` 4. Reset is applied in the first
  cycle only. Receive valid, start and end flags and ``m_axis_tready`` are
  free in every cycle. Count, MAC error and port are held at zero, because
  they do not steer framing. The data is zero except the first byte of
  each start segment, which carries the packet's arrival number, and the
  register port is idle, so the second pass stays off. The order proof
  leaves out traces in which normalisation rule 3 drops a packet whole
  (``RX_DROPPED`` stays zero), because such a drop is specified.
  Truncation by rules 2 to 4 remains.

  Right after ``read_slang`` the harness cuts twelve nets free
  (``dv/formal/frame/cuts.ys``), so that Yosys removes the logic behind
  them before it splits the wide struct registers, which otherwise takes
  most of the run. The nets are the results and walk reports that reach
  the egress from the lane delays and the second-pass lane
  (``lane_out_0``, ``lane_out_1``, ``lane_out_2``,
  ``delayed_report_0``, ``delayed_report_1``, ``report_if_2``), the L4
  results of ``rpe_csum_check`` in the egress (``u_egress.l4``), the root
  table and active epoch that the ingress takes from the register block
  (``prof_if.root``, ``epoch_if.active``), the deep capture reads of the
  handover (``deep_if.read``, ``deep_if.index``) and the drain flag of
  the register block (``u_cfg.block_empty``). What remains is the
  ingress without its root lookup and deep capture, the egress without
  its metadata, status and checksum paths, and the ``PASS_CTRL`` write
  path of the register block, which drives ``pass_enable`` and
  ``pass_clear``. The three lanes, the lane delays, the handover, the
  match bank and the rest of the register block are removed. The drain
  flag is the only cut value left in the model, and it gates nothing
  but a ``PASS_CTRL`` write, which the idle register port never makes.
  The ``_pass`` run (``RPE_PROVE_PASS``) makes one ``PASS_CTRL``
  write of 1 right after reset and assume the write is taken and no beat
  arrives before the mode is on, so the free drain flag can only let
  that one write through. ``frame/order_pass`` then checks order.
  Every run checks after ``prep`` that no other cut value is left and
  stops with an error otherwise. The model is therefore the one that
  Yosys would prepare without the cuts, apart from that flag, and a
  change of the design that made framing depend on a cut net fails the
  run instead of weakening the proof.

  ``frame/latency_pass`` (``RPE_PROVE_ENTRY``) proves the latency L2 with
  one more cut, at the entry of the payload delay line. An admission is
  the unstalled cycle in which its start beat enters the line, and
  ``frame/latency`` asserts that ``admit`` equals the start segments
  entering the line in every cycle, so the ingress decides only which
  beats enter and when. The run cuts ``beat_if.beat`` free, which covers
  every beat sequence the ingress could send, and assumes only that no
  beat enters before the mode is on. In place of the arrival numbers,
  the first bit of a segment marks the followed start and is clear in
  every other beat written to the line. After ``prep`` the line's rows
  are mapped to registers and split, so only the marker bits of the data
  remain. The check after ``prep`` allows the drain flag and the entry
  beat, whose fields keep the names of the ingress wires that drove
  them (``p1_pop``, ``beat_sop``, the FIFO read data and the line's
  ``framing_in``). The write is accepted in cycle 2, the mode is on from
  cycle 3, and a start beat that enters in cycle 3 is presented in cycle
  34. At depth 50 the run therefore follows every start beat that enters
  in the first 15 cycles with the mode on to its presentation, one fewer
  for each cycle of backpressure, and checks for every later one that it
  is not presented early.

  The same property without the entry cut, run at depth 40 with yices,
  spent 271 s in Yosys and 57 s on steps 0 to 37, and step 38, the first
  at which the followed beat can leave, was still open after 13 minutes.
  Mapping the delay line to registers brought steps 0 to 37 down to 20 s
  and left step 38 open after 17 minutes. With ``abc bmc3`` step 38 took
  617 s and 654,000 conflicts, which shows that the cost lies in the
  ingress traffic ahead of the followed beat and not in the line. With
  the entry cut, ``abc bmc3`` passes step 49 after 34 s and each further
  step about doubles the time (step 50 after 75 s), while yices took
  128 s to pass step 48. At a load average of about 20, Yosys took 12.5
  minutes to prepare this model, 11 of them in ``read_slang``. In a
  ``make formal`` run at a load average of about 15, the run took 727 s, of which Yosys took 641 s (272 s of processor time)
  and ``abc bmc3`` 39 s. An ``abc
  pdr`` run of the same model, for an unbounded result, was stopped
  without one after 18 minutes, with its frames between 31 and 36. A
  copy that expects L2 + 1 fails in cycle 34, where the beat that entered
  in cycle 3 is presented after 31 unstalled cycles, so the followed beat
  does reach the output.
- ``epoch``: ``rpe_cfg`` and ``rpe_match_bank`` at the small sizes. The
  register port is driven by a master that holds each write until it is
  accepted and writes only ``COMMIT``, ``TBL_CMD`` (any command word) and
  ``TBL_DATA0``. Admissions are free in unstalled cycles, and each packet
  leaves its lane exactly ``LAT_HEAD`` + ``LAT_LANE`` unstalled cycles
  later, as the pipeline table gives it. ``frame/latency`` proves the
  end-to-end figure that this timing is part of. The lanes, the digest and
  the statistics are not included. The read side (every lookup uses the
  packet's stamped epoch and matches member entries only) is left to the
  transition match checker.
- ``bounds/minimum``: one ``rpe_parse_stage`` with every input free,
  including the 256-byte window and the match response. Walks are assumed
  to reach the stage with the cursor inside the window, as the header
  lemmas show the stage before leaves them, and the length field inside
  the minimum length, as the driver must keep it. Flag-field and TLV nodes
  are left out, and every hash profile passes its parity and membership
  checks, which the stage makes before the bounds.

A depth of N cycles covers reset in the first cycle and every input
sequence over the next N - 1 cycles. At depth 30 the framing proofs see
the packets that arrive in the first few cycles leave, with backpressure.
At depth 6 the minimum proof sees every node that can enter the stage,
because the stage holds no state from one node to the next.

``frame/latency`` still runs to depth 28, so at the small configuration's
latency of 22, one cycle more than before the steering hash, it covers one
cycle less of admissions. No cover run shows how deep the traffic in the
framing proofs reaches.

Header bound
------------

The header lemmas run one ``rpe_parse_stage`` with every input free,
including the 256-byte window, any cursor, every length-function
parameter, any flags word and flag-field profile, the window length, the
descriptor and the match response. A checker bound into the stage
(``dv/formal/bounds/rpe_header_lemmas.sv``) states each lemma on the
stage's own registers. The header length is the length function of the
interface specification at 48 bits plus the sizes of the flags present in
the big-endian flags word at ``word_off`` of the view.

The chain runs as follows. Every slot that enters a stage is valid only
with a window length of at most 256, a running cursor inside the window,
and every TLV region of 1 byte or more that ends inside the window. The
``entry`` lemma shows that the lane's stage 0 slot holds this, given a head
window length of at most 256. The ``view`` lemma ties the view to the
window bytes at the cursor, and ``carry_1`` carries the view, the mask shift
and the node into the cycle 1 registers. The ``length`` lemma gives the
node's header and flag lengths from those registers, and ``carry_2``
carries them, with the sum terms and the node, into the cycle 2 registers.
The ``sums`` lemma replaces the carry-save sums of the node checks with
plain sums, and the ``checks`` lemmas give the outcome of the node and
show that the slot leaves as a stage assumes it arrives. ``carry_out``
carries that into the stage's output register, which is the input slot of
the next stage (``stage_slot[k+1]`` in ``rpe_lane``). So in every stage and
every cycle, a node whose header passes the window of a packet not held
whole ends the walk with ``TRUNCATED``, or with ``PARITY`` or ``CONFIG``
when a profile check failed first, and a node that passes reads nothing
past the window.

The ``checks`` lemmas take the sums as the ``sums`` lemma gives them: the
run cuts the six sums of ``rpe_node_checks`` free and assumes them equal
to the plain sums. With the carry-save sums in place the bound lemma did
not finish in 15 minutes. ``carry_1``, ``carry_2`` and ``carry_out`` cut
the view and mask shift, the cycle 2 terms, and the leaving slot,
respectively.

The stage lemmas run on stage 0, and the three ``checks`` lemmas and
``carry_out`` run again on the last stage (the tasks ending in ``_last``),
where the header limit is always reached. The small configuration has no
stage between the two. The ``view``, ``length``, ``sums``, ``carry_1`` and
``carry_2`` lemmas were run on stage 0 only, because nothing they assert
depends on the stage number.

The head window length of at most 256, which the ``entry`` lemma takes as
given, is proved by ``bounds/window`` on ``rpe_ingress``. A head window is
either the full 256 bytes, the count of its end segment, or 128 bytes plus
that count, so the bound holds when every segment count is at most 128.
Normalisation writes only such counts into the skid FIFO (a count of zero
or above 128 becomes 128), and the capture reads them from there. The
harness leaves the receive stream, ``advance``, the root table and the
active epoch free, resets in the first cycle and frees the reset after
that, and cuts out the FIFO's data RAM, whose output only carries packet
bytes. It asserts that every count held in the FIFO is at most 128, that
the capture's read registers hold such counts once they have been loaded
after reset, that a valid start in the capture's lookup registers has a
window length of at most 256, and that so has every valid head leaving
the ingress. The heads of ``rpe_ingress`` go to the lanes unchanged.

Header bound with the second pass
---------------------------------

The header lemmas leave ``pass_enable`` free in every cycle, so each
``bounds/header`` run covers a head lane stage with the second pass off and
on. The mode is read in stage cycle 3 and is not carried with the slot,
because it changes only while the block is empty. No proof covers a mode
switch between packets.

A node whose minimum ends past the window, or whose header ends past it
once the length function has passed, is handed over when the mode is on,
the packet has the full-window flag, is not held whole and has no head
gap, and neither profile check failed. The slot then leaves the stage
exactly as it entered the node, except that the running flag is cleared,
the resumed flag is set and the resume stage is the stage's own. Every
other such node ends the walk with the code of the first failing check, as
with the mode off (``checks_bound``). Both cases are stated on the minimum
and the header together, so with the mode off the lemma also covers the
minimum bound that ``bounds/minimum`` checks in a bounded run. The
saturated length of the function must be bounded above for this, because
the lemma adds it to the cursor at 48 bits, so ``length`` also shows it
below 2\ :sup:`40`. ``checks_handover`` shows that no other node changes
the resumed flag or the resume stage, which makes the handover rule exact.
The two lemmas are separate runs because together they took 875 s at a
load average of about 45.

The head lane slot invariant has two more terms than the one above. A slot
that enters stage k holds no TLV region of stage k or later, and a
handed-over slot is stopped, has its cursor inside the window and holds
no region from its resume stage on. ``entry`` shows this for stage 0 and
``checks_slot`` for the slot that leaves each stage. A handed-over slot is
not running, so no later stage walks it or hands it over again.

``bounds/second`` runs the same lemmas on a stage of the second-pass lane
(``PASS`` 1). There the slot's window, window length and held-whole flag
are those of the second window, and its cursor counts from the resume
cursor, which the slot holds as ``base``. A stage walks a slot only from
its resume stage on. The carry lemmas keep every valid slot of cycles 1
and 2 equal to the slot that entered the stage, and ``checks_handover``
shows that a slot not walked leaves cycle 3 unchanged, so a stage below the
resume stage passes the slot through untouched. The invariant of this
lane holds only the regions from the resume stage on to the second window,
because the slot keeps the regions of the first pass below it, which lie
in the head window. ``sums`` is not run again, because ``rpe_node_checks``
does not depend on ``PASS``.

The ``entry`` task of ``bounds/second`` closes the chain between the two
lanes. It runs ``rpe_pass_handover`` with the output of its wait RAM
(``held``) cut free and taken to be a handed-over slot as the last stage of
a head lane leaves it, and shows that the shift registers and the entry
slot of the second-pass lane then hold their invariants after every clock
edge. The second window length is at most 256 because the head bytes left
after the cursor and the deep bytes taken together are at most the head
window length. That the wait RAM returns each slot as it was written is
not proved, and is tested by ``unit_pass_handover``. The TLV ``feed``
lemma covers the lane tail of a head lane only, and the second-pass lane
tail, whose slot also holds the regions of the first pass, has no lemma
of its own.

Full-window heads
-----------------

A packet that extends past its 256-byte window fills at least three
128-byte segments, and a beat carries two. A beat that starts a packet in
each segment must therefore end the first one in segment 0, and at most
one of the two heads taken from it has the full-window flag. The second
pass takes one deep capture entry per beat on this rule.

``ingress/full_head`` proves it on ``rpe_ingress`` at full size. The harness
(``dv/formal/ingress/rpe_full_head_formal.sv``) leaves the receive stream,
``advance``, the root table, the active epoch and the deep capture reads
free, resets in the first cycle and frees the reset after that, and cuts
out the RAMs, as ``bounds/window`` does. Its inductive invariants follow a
beat from the skid FIFO to the heads:

- every FIFO entry with a start in both segments has an end in segment 0;
- so has the capture's read register while it holds a popped beat;
- a lookup register with both starts valid has the end of segment 0;
- two valid heads never have ``full`` set on head 0.

The property itself, that the heads of one cycle are never both valid with
``full`` set, follows from the last invariant. A copy of the design whose
normalisation does not end the open packet when segment 1 starts fails the
induction, and a bounded run of 12 cycles on it, with the invariants left
out, reaches two full heads in one cycle. ``a_one_full_head`` in the
ingress checker states the property for simulation.

``ingress/full_head_four`` runs the same harness in the small 800GbE build,
where each pair of segments has its own form of these invariants. Two more
invariants hold for every two segments of a beat: a FIFO entry or a popped
read register that starts packets in both has an end between them, and a
lookup register or a head pair no more than two segments apart has the end
of the first (for heads, no ``full`` on the first). Two full heads in one
cycle then lie in segments 0 and 3, which the proof asserts beside the
per-pair property and which ``a_full_heads_apart`` states for simulation.
The proof is unbounded, by induction at depth 2.

TLV engine
----------

The TLV lemmas run ``rpe_tlv`` with 16-byte regions and a checker bound
into it (``dv/formal/tlv/rpe_tlv_lemmas.sv``). The window, the region and
every profile field, type entries included, are free. Regions are 1 to 16
bytes long, which is the engine's contract, and the ``feed`` lemma shows
that the lane tail hands an engine only such regions when the slot leaves
the last stage as the header lemmas give it. The ``carry`` lemma carries
the fetched fields, the window byte at the probe, a rising table, the count
limit and the rule that a failing TLV makes no record through the
registers of cycles 1 to 5, so that every assumption of the cycle lemmas
holds in every cycle.

The lemmas compose as follows. Write J for the position table of cycle 2,
which the ``position`` lemma ties to the serial walk at every position that
does not fail, and which rises. The ``step_2`` lemma gives the table J^4
and the positions met in the first four steps of the walk along J.
Widening a set S that holds the first n positions of the walk by one step
of J^n adds the next n positions, because J rises. So the ``step_8``
lemma, with the table J^4 taken in, gives J^16 and the first 16 positions,
and the ``step_32`` lemma gives the first 64. A rising table over 16
positions reaches the terminal in at most 16 steps, so the reached set of
cycle 5 holds every position of the walk along J, in region order. The
failure flags, records and count limit pass from cycle 2 to cycle 5
unchanged.

The ``walk`` lemma proves this composition. Its checker keeps a copy of
J and of the first-position flag beside the region in cycles 3 to 5, taken
on the same ``advance`` as the engine's own registers. In the form of a
carry lemma it checks that, after one clock edge with any ``advance`` and
any reset, the registers of cycle 3 hold J^4 and the first 4 positions of
the walk along their copy of J, those of cycle 4 hold J^16 and the first 16
positions, and the reached set of cycle 5 holds exactly the positions of
the walk along its copy of J. It assumes the same of the registers before
the edge, the ``carry`` invariants, and the outputs of cycles 3 to 5 as
the step lemmas give them, with those outputs cut free. That the failure
flags, records and count limit reach cycle 5 unchanged is read from the
engine, where each cycle copies them, and is not a lemma.

The serial walk of the specification visits the positions of the walk along
J up to and including its first failing TLV, because J agrees with it at
every position that does not fail. A TLV that fails its source bound keeps
its pointer, so the reached set can hold positions past it. The
``collect`` and ``records`` lemmas walk the reached set in region order and
stop at the first failing TLV or at the count limit, which is where the
serial walk stops, so the starts, exception code and records are those of
the serial walk. The ``position`` lemmas add that every record's source
bytes lie inside its own TLV. With the header bound, which places every
TLV region inside the window, no TLV record reads past the window.

The ``timing`` task checks the control path that moves a region from one
cycle to the next: nothing leaves before the first region taken after
reset, and that region leaves exactly six advancing cycles after it was
taken, with any pattern of stalls up to a depth of 8 cycles. The ``cover``
task reaches a result with each exception code and one held through a
stall. Back-to-back regions and longer stalls are left to the unit test.

Test plan
=========

Every test below runs in ``make test`` on a fixed seed, with the bound
checkers compiled in and assertions on. The top-level tests compare every
packet with the reference model (the status word in all 384 bits, the
steering hash included), check a latency of exactly 52 unstalled cycles,
and end with the statistics check.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - test
     - what it covers
   * - ``unit_parse_stage``
     - length function over every parameter, IPv4, TCP, IPv6 extension
       header and Geneve lengths, GRE flag fields in all eight C, K and S
       combinations, bounds at bytes 256 and 257 and inside packets held
       whole, length fields past the window, conditions, counters and their
       limit, overlay, encapsulation depth and limit, leaf, miss, hit, header
       limit, configuration and parity codes, random nodes, stalls and reset
   * - ``unit_tlv``
     - ``rpe_tlv`` against a serial walk written in the testbench, with
       IPv6, TCP, Geneve and random profiles, a pad and an end-of-list at
       every position, each length error at every position, 15 to 17 TLVs
       under every count limit, random offsets and lengths of 1 to 64
       bytes, 65-byte regions that are sent but not checked, records,
       random stalls, idle inputs and two resets in mid-traffic. A
       concurrent assertion checks ``starts`` against the serial walk on
       every valid result.
   * - ``unit_ingress``
     - normalisation rules 1 to 4, overflow while frozen at several
       occupancies, the segment-1 hold and look-ahead with idle beats,
       ``HOLD_WAIT`` at its boundary, back-to-back frames at one beat per
       cycle, random traffic and reset
   * - ``unit_cfg``
     - every register and response, table command round trips for the
       four image widths, commit timing at c+3 and c+4, the drain with and
       without traffic, a read and a write in one cycle, an access in
       the first cycle after reset, and ``PKT_IN`` read as a low and a high
       word across the carry into bit 32 with the address left on the bus
       between the two reads, and each IP validator written with all 15
       other checksum kinds into a match and a root entry, refused in cycle
       c with the entry and the staging unchanged, beside its own kind and
       IP kinds without an IP validator, which are accepted
   * - ``unit_egress``
     - delay, order and pairing of metadata under random and
       ``tvalid``-waiting receivers, and reset in mid-traffic
   * - ``unit_md_assemble``
     - walk order, later records winning, frames, area clipping,
       immediates, window bytes past 256, and the stop point
   * - ``unit_xmatch``
     - ``rpe_xmatch`` against the match rules of the specification, with
       random entries, some with inverted parity or a mismatched
       membership copy, lookups in every cycle and reads of the entry
       written in the cycle before
   * - ``unit_root_lookup``
     - ``rpe_root_lookup`` with random root tables, sparse port sets,
       inverted parity and mismatched membership copies, and entries
       rewritten under lookups
   * - ``unit_stats``
     - ``rpe_stats`` at the full event rate with reads, clears and counters
       preset near their wrap, and ``rpe_par_capture`` with every start
       state of ``PAR_STATUS`` bits 0 and 1 against every write and set of
       reports in one cycle
   * - ``unit_digest``
     - padding and compression against ``hashlib``, table images through
       the configuration block, the requests refused during a digest or a
       drain, the valid bit, and reset in mid-digest followed by a read or
       a start in the first cycle. Every image, from the empty one to one of
       every entry, is digested twice more and polled from cycles c+1 and
       c+2, so that the first cycle in which busy reads clear is measured
       exactly and checked against the digest bound of the interface
       specification. The testbench runs in the full and the small
       configuration
   * - ``unit_toeplitz``
     - ``rpe_toeplitz`` against a bit-serial Toeplitz product written in the
       testbench. The five IPv4 and three IPv6 examples of Microsoft's
       "Verifying the RSS Hash Calculation", with and without ports, are
       each laid out 40 ways over the areas and fields and checked against
       their published hash values, which the testbench's own product must
       also give. Then a single set bit at each of the 288 input positions,
       random profiles, keys, depths and blocks back to back, idle cycles,
       stalls with the inputs held or random, and resets of one to three
       cycles in mid-stream. Every cycle's output is compared, stalls
       included, and every packet not dropped by a reset must come out
   * - ``unit_validate``
     - ``rpe_validate`` against the validator rules written as a function
       in the testbench, whose result each directed case must also match
       as stated by hand. Every version, IHL, TCP data offset, GRE version,
       VXLAN and Geneve first byte and UDP length up to 9, each reserved
       VXLAN bit, IPv6 loopback and multicast addresses with every flags
       and scope nibble, and each end rule at and one past its bound
       against a usable, fragmented, end-unknown or absent IP layer, held
       whole or not, at cursors 0 to 512. Then 300,000 random vectors
       near the bounds. The run fails unless every rule of every
       validator fails at least 20 times and every validator passes as
       often
   * - ``model_selftest``, ``dissect_check``
     - the model against hand-computed values, including the two worked
       checksum examples of the specification and the order of the L4
       result rules, its header offsets and field values against scapy and
       tshark, and its checksum verdicts against tshark's own validation
   * - ``regs_header``, ``regs_pkg``
     - the C register header compiles and agrees with the package
   * - ``five_tuple``
     - the reference's tuple parser on TCP and UDP, with a receiver that
       waits for ``tvalid``
   * - ``gre_ipv6_tcp``, ``gre_flags``
     - Ethernet, IPv4, GRE, IPv6, TCP, and GRE with every combination of
       checksum, key and sequence
   * - ``qinq``, ``vxlan``, ``geneve``, ``ipv6_ext``, ``tcp_options``
     - the remaining graphs, with their first two TLV regions parsed
   * - ``tlv_options``
     - Geneve, hop-by-hop, destination and TCP options built by scapy and
       at random, Pad1 and PadN beside a zero-length Geneve option at the
       region end, 16 and 17 TLVs, regions of 62, 64 and more than 64
       bytes among the first two, a nine-header walk whose third and
       fourth regions are reported in their status slots, and records
       that overwrite those of their own node and are overwritten by later
       nodes
   * - ``tlv_bounds``
     - record sources against the end of their TLV: an 8-byte TLV at
       window bytes 248 to 255 whose entry reads 8 bytes from TLV offset 4,
       in a TCP option, a hop-by-hop and destination option and a Geneve
       option region, sources ending one byte before, at and one byte past
       the TLV end at the window end and inside the window, sources whose
       end is 256 or more in 8-bit arithmetic, a source failure at the last
       TLV under the count limit and at the first one past it, failures in
       the second and in an unparsed third region, and random TLVs around
       their source ends (graph ``tlv_bounds``)
   * - ``tlv_errors``
     - TCP option lengths 0 and 1, TLV headers cut by the region end and
       TLVs passing it in all three formats, ``TLV_LIMIT``, an error in
       the first region while the stage walk goes on, errors in the second
       and in both regions, errors in unparsed regions, and an error
       that replaces a later stage exception, a leaf or a truncation
   * - ``bounds``, ``runt``, ``exceptions``
     - headers ending at 256 and 257, a 13-byte runt with the MAC error, and
       every exception code the lanes produce
   * - ``parity``
     - an entry written with ``WRITE_BAD`` in a match entry at stages 1 and
       3, a match entry hit at the header limit, the GRE flag-field profile
       and a root entry, each under traffic and then loaded again until
       ``WRITE`` has replaced the bad entry
   * - ``commit``, ``commit_offsets``, ``drain``
     - two graphs and a commit under traffic, including beats whose two
       packets straddle it, commits at every offset from c to c+5 of an
       admission, and the drain's responses
   * - ``hold``, ``overflow``, ``reset``
     - segment-1 packets with idle beats, the hold wait boundary and head
       gap, skid FIFO overflow under a long freeze, and reset in
       mid-traffic followed by an access and a packet
   * - ``latency_port``
     - the latency from the receive port, on graph ``five_tuple`` with
       ``m_axis_tready`` high throughout. A head window completes in the
       cycle in which the beat that carries the packet's byte 256, or its
       end when that comes first, is accepted, and the latency runs from
       there to the first cycle in which the packet's start segment is
       presented. The traffic is short packets, each ending in its own
       segment, followed in the same beat by a 400-byte packet in each
       later segment in turn, a 600-byte packet filling its start beat from
       segment 0, back-to-back packets that end in their start beat or
       continue from segment 0, and the end of a packet followed by a
       400-byte packet in each later segment. Every start beat but the
       back-to-back ones is followed by 0, 1, 5, 10 and 15
       (``HOLD_WAIT`` - 1) idle cycles in turn. The run prints the latency
       of each stimulus label per start segment, leaves truncated packets
       out, and fails unless every packet shows the same value of at most 56
       cycles. It also runs as ``small_latency_port``, ``x4s_latency_port``
       and in ``make test-800g``
   * - ``reset_short``
     - resets of one cycle with the second pass on: on an idle block more
       than L2 cycles after the last admission, and twice in mid-traffic, each
       followed by a ``PASS_CTRL`` read of 0 in the first cycle after
       reset, then packets on empty tables and the counters
   * - ``random``, ``throughput``, ``linerate``
     - random graphs and features with backpressure (``random`` with a
       random hash profile and key on about five nodes in six, some
       profiles shared, drawn from their own stream so that the packets of
       a seed are unchanged), 20,000 back-to-back
       64-byte frames over graph ``csum`` with IPv4 header, TCP, UDP and
       ICMP checks (about one in five with a spoiled checksum), and a 64- to
       9,216-byte mix at 400 Gb/s, half of it with L4 ranges that run to
       the frame's end
   * - ``csum_layers``
     - graph ``csum`` with good and spoiled checksums: TCP and UDP over
       IPv4 and IPv6, ICMPv4 and ICMPv6, IPv4 header checks of one and two
       IPv4 headers, IPv4 and IPv6 in IPv4, hop-by-hop, routing headers
       with segments left 0 and 1, IPv6 fragment headers, IPv4 fragments
       (MF and an offset), VXLAN over IPv4 (outer UDP and inner TCP) and
       over IPv6 with a zero outer UDP checksum, two VXLAN layers whose
       third L4 node is not checked, zero UDP checksums over IPv4 and IPv6,
       a UDP length below the IP payload, above it and below 8, an IP end
       below the TCP minimum and past the frame, Ethernet padding to 60 and
       64 bytes, trailers ending at bytes 256 and 257 and past the window,
       TCP, UDP and ICMP at an odd offset behind a 5-byte shim, TCP and
       ICMPv4 without an IP layer, and a TLV stop at hop-by-hop that cuts
       the TCP or IPv4 node after it. Each frame is sent twice, packed or
       forced to a segment, with idle beats and 25% backpressure. The
       generator stops when the model disagrees with the results a frame
       was built to carry.
   * - ``csum_jumbo``
     - every L4 kind, VXLAN with an inner TCP and ICMPv4 without an IP
       layer, with ranges to the frame's end at 257 to 9,216 bytes
       (segment boundaries and one byte around them), good, with a
       spoiled checksum field or IPv4 header, and with one flipped payload
       byte in a later segment, a UDP length and an IP end one trailer
       short of the frame, paced at 300 Gb/s with 30 and 40%
       backpressure
   * - ``csum_placement``
     - two packets ending in one beat, a packet starting and ending in
       segment 1 right after another ends in segment 0, an end and the
       start of a long packet in one beat, packets starting in segment 1,
       and random back-to-back sizes, each with checksums good and bad,
       on an idle link, paced with 30% backpressure and with idle beats
   * - ``csum_errors``
     - MAC errors on frames of 60 to 9,216 bytes, a zero UDP checksum and
       a fragment, runts, head gap packets with good and spoiled IPv4
       headers, gaps of 10 to 30 cycles after the first, second or third
       beat, and packets closed by the next start, with backpressure
   * - ``csum_overflow``
     - the ``overflow`` procedure on frames of graph ``csum`` with ranges to
       the frame's end, so that cut packets must show unverified checks
   * - ``epochs``
     - the ``exceptions``, ``random`` and ``tlv`` graphs each loaded
       once into epoch 1 and once into epoch 0 (after a commit of the empty
       tables), with and without backpressure, so that every exception code
       but ``PARITY``, every GRE flag combination, every TLV length format
       and encapsulation depths 0 to 3 are seen in both epochs
   * - ``stats``
     - every counter after reset, after traffic with backpressure and MAC
       errors, after a clear on an idle link and under traffic, and after a
       reset, a write of 0 to ``STATS_CTRL``, and the block's ``SLVERR``
       responses
   * - ``digest``
     - ``DIGEST0`` to ``DIGEST7`` against the SHA-256 of the idle epoch's
       image (FIPS 180-4) for the empty table and for every graph, loaded
       in turn under traffic, a one-bit change in one entry, inverted
       parity, valid cleared by a start, a table write, a membership command
       and a commit but not by ``READ``, every match-table command at
       stages 12 to 15 refused with the staging registers, ``TBL_TAG`` and
       the digest unchanged, a commit, table commands and a
       second start refused during a digest, a start refused during a drain,
       and reset in the middle of a digest followed by an access in the
       first cycle
   * - ``parity_capture``
     - ``PAR_STATUS``, ``PAR_COUNT`` and ``irq`` after walks that meet an
       entry written with ``WRITE_BAD`` in the root table, a match entry
       that is not the hit, the hit at stages 1 and 3, a flag-field profile
       and a TLV profile, with ``IRQ_ENABLE`` set and clear, the overflow
       bit, writes of 0, 1 and 2 to ``PAR_STATUS``, a write to
       ``PAR_COUNT``, and two lanes reporting in one cycle
   * - ``exception_lanes``
     - every code of the ``exceptions`` graph and ``TLV_LIMIT`` in all
       three formats, with every packet started in segment 0 and then in
       segment 1, first without and then with 30% backpressure. Then an
       entry written with ``WRITE_BAD`` in the root table, in a stage 3
       match entry and in the GRE flag-field profile, each met first by
       one packet in lane 1 alone and then by both lanes under
       backpressure, and the overflow bit cleared alone in the cycle of a
       report, checking ``PAR_STATUS``, ``PAR_COUNT`` and ``irq`` after
       each step
   * - ``parity_tlv_stop``
     - a TLV exception at an earlier node while a later node meets an entry
       written with ``WRITE_BAD`` (a match entry at a later stage and at
       the region's own lookup, a TLV profile of a later node, entries
       after a Geneve region), checking the TLV code together with the
       parity flag, walks that meet only one of the two, and ``PAR_STATUS``
       and ``PAR_COUNT`` after each
   * - ``par_clear``
     - ``VERSION``, then a first parity error latched and read, and a
       second error from the other epoch whose report lands two cycles
       before to two cycles after the write back of the value read to
       ``PAR_STATUS``, one run per offset, checking ``PAR_STATUS``,
       ``PAR_COUNT`` and ``irq`` in every cycle around the write. Writes to
       ``PAR_COUNT`` with no report near them, with a report one cycle
       before, in and one cycle after their own cycle, and with the reports
       of both lanes in their cycle
   * - ``rx_framing``
     - receive framing that the MAC can send, with and without
       backpressure: stray beats between packets, packets without an end
       closed by a start in the same beat or the next (128 to 640 bytes,
       from either segment), ends on a full segment whose count is sent as
       0 or above 128, with and without the MAC error, gaps of 15, 16 and
       30 idle cycles after the second or third beat of a packet from
       either segment, and ``RX_DROPPED``, ``RX_TRUNCATED`` and
       ``RX_STRAY`` at the end
   * - ``tbl_timing``
     - a ``WRITE`` table command to an idle-epoch root entry that moves
       the packets of its ports to another walk, followed in separate
       rounds by a ``COMMIT`` write at c+1 to c+5, a ``DIGEST_STATUS`` read
       at c to c+5 after a digest, and a ``READ`` command of the same entry
       at c+1 to c+5, c being the command's cycle. It checks the cycle in
       which each handshake is accepted, the response cycle c+3, the
       responses, the values read, and that packets admitted from the
       commit cycle + 4 walk the written entry and earlier ones the old
       table. A digest start as the next write is not placed
   * - ``features``
     - graph ``features``, once on an idle link and once with backpressure:
       length fields of two to four bytes with a shifted mask, a swap and
       a multiplier of 15, results below the minimum in packets past the
       window, an overlay node and a loop of them, decrement at zero,
       clear and the counter limit, encapsulation limits 0, 2 and 3 (taken
       as 2), header limits 1, 2, 12 and 13, three-byte ternary keys in
       priority order, flags present on a clear bit and on a two-bit
       pattern, both conditions, one node that fails several checks at
       once, records clipped at the area end, and a root on every port
       listed last. Then 400 back-to-back walks of twelve visits each on
       both lanes for the node counters, two root entries written with
       ``WRITE_BAD`` and hit from ports with and without a root, a bad
       match entry at stage 2 against walks that look up there, end at a
       leaf there or fail there, and register addresses with bits 1:0 set.
       The generator asserts each packet's exception against the rule it
       exercises.
   * - ``hash_rss``
     - graph ``hash_rss`` with the published receive-side scaling key on
       every profile: the five IPv4 and three IPv6 examples of *Verifying
       the RSS Hash Calculation* (Microsoft), with TCP for the hash with
       ports and with UDP for the hash of the addresses, with and without
       IPv4 options and TCP options, in both segments. The generator
       checks the model's status words against the published values. A
       profile without fields (ICMP, valid with a zero hash), a walk that
       names no profile (ARP) and an ICMPv6 miss after IPv6, the
       ``VERSION`` and ``PARAMS`` registers and a ``READ`` of every
       profile. Then the graph is loaded and committed again, so that its
       profiles are members of both epochs without a rewrite, and every
       example is sent once more with TCP and with UDP in the other epoch.
       58 packets
   * - ``hash_areas``
     - graphs ``vxlan``, ``geneve`` and ``qinq`` with profiles that read
       the base, frames 0 to 2 and the current frame: outer, single and
       double VXLAN, a third VXLAN over the encapsulation limit, inner
       frames without IP at depths 1 and 2, a failed VXLAN condition, an
       inner ICMP miss, a window end inside the innermost TCP, Geneve with
       inner Ethernet, IPv4 and IPv6, Geneve in Geneve, an unknown Geneve
       protocol, a malformed Geneve option whose TLV exception ends the
       walk at Geneve after the inner nodes named profiles, and QinQ (its
       tag chain bounded at three) with one and two tags, a tag without IP
       and the counter limit, three packets each. 63 packets
   * - ``hash_tunnel``
     - graph ``hash_tunnel``: walks that stop after VXLAN, GRE or Geneve
       before an inner node names a profile (no transition for a non-IP
       inner frame, ERSPAN and an unknown Geneve protocol, head gap
       truncation in the inner IPv4, a VXLAN packet without an end closed
       by the next start inside the inner IPv4, the header limit at the inner
       Ethernet, VXLAN and GRE, and the counter limit at the inner
       Ethernet). The generator asserts that the outer node at depth 0
       chooses, that the final depth is 1 or more, and that the frame of
       the final depth would give another hash. Whole tunnel walks are
       sent as the contrast. 84 packets
   * - ``hash_commit``
     - three ``five_tuple`` graphs whose profiles differ in key, fields,
       index and node, the second loaded and the third written over
       profile 0 of the idle epoch under traffic, eight commits under
       traffic with idle beats and backpressure, and a ``READ`` of each
       written profile. 390 packets
   * - ``hash_parity``
     - ``WRITE_BAD`` in the IPv4 hash profile alone, together with the
       IPv4 to TCP action at stage 1 and with the Ethernet to IPv4 action
       at stage 0, and in the TCP profile of IPv6 at stage 2, each in a
       copy of ``hash_rss`` that the two epochs take in turn. It checks
       ``PAR_STATUS``, ``PAR_COUNT`` and ``irq`` after walks that miss the
       bad entries, after one and three reports, and after two lanes report
       in one cycle, then clean tables with no report. 54 packets
   * - ``hash_config``
     - the IPv6 and TCP over IPv4 profiles of ``hash_rss`` left out of the
       epoch (``CONFIG`` at their node, the IPv4 profile chosen for TCP),
       then ``WRITE`` and ``WRITE_BAD`` of a profile that no epoch holds
       with 36 and 37 input bytes, area codes 5 to 7, fields that end at
       and past byte 32 of their area, a disabled field that breaks every
       limit, no field, and writes to a profile of the active epoch, each
       followed by a ``READ`` of the stored image. Last, the IPv6 profile,
       still no member, is written with ``WRITE_BAD``, so that IPv6 walks
       end with ``PARITY`` instead of ``CONFIG``, and ``PAR_STATUS`` and
       ``PAR_COUNT`` are checked. After a commit, IPv4 names a profile
       whose two disabled fields hold area codes 5 and 7. 84 packets
   * - ``pass_ipv6_ext``
     - graph ``random`` with the second pass on: IPv6 with a hop-by-hop
       header of 104 to 248 bytes, then destination options of 8 to 64 or
       104 to 248 bytes and routing headers in seven orders, and TCP or
       UDP past byte 256, so that the long region takes a slot and a
       short one is parsed in the second window. Pad1 and PadN beside an
       empty option end a destination region that starts at 198 to 310.
       Header offsets and checksum verdicts are compared with scapy and
       tshark. 295 packets
   * - ``pass_bounds``
     - graph ``bounds``: a blob crossing byte 256 from every cursor c of
       200 to 256, with ``end``, ``tail`` and ``far`` after it, a blob
       ending at 256 followed by a node at 256, one ending at 257, nodes
       ending at c + 256 and c + 257 (the resumed node and a later one),
       and packets ending one byte before, at and after each of these and
       at c + 256 and c + 257, so that both ``LENGTH`` and ``TRUNCATED``
       stop the second pass. The generator asserts the handover cursor of
       every crossing. 1,424 packets
   * - ``pass_tunnels``
     - graph ``random`` with hash profiles on the inner IP and L4 nodes and
       on VXLAN: GRE to IPv6 and a long hop-by-hop header, two GRE levels
       behind long IPv4 headers, VXLAN, Geneve and VXLAN in VXLAN behind a
       hop-by-hop header, and Geneve options that cross byte 256, so that
       frame records and the hash come from inner nodes of the second
       pass. The generator asserts at least 40 hashes chosen there.
       Offsets and checksums are compared with scapy and tshark. 240
       packets
   * - ``pass_csum``
     - graph ``csum``: TCP over IPv6 and TCP and UDP over IPv4 in IPv6
       behind a hop-by-hop header of 176 to 1,000 bytes, so that the L4
       node lies below and above byte 256 and the IPv4 header check runs
       in the second pass, in frames of up to 9,216 bytes with a good
       checksum, a spoiled field or a flipped byte near the end, and
       trailers that end inside and past the second window. ICMPv4 over
       IPv4 (one to four levels) in IPv6 behind a hop-by-hop header puts
       the ICMPv4 node of the second pass at bytes 274 to 454, with its
       range to the frame's end all zero, zero but for a last byte of 1,
       0xFFFF in the checksum field or in the last two bytes, or a good
       checksum over random data, in frames of 400 to 9,216 bytes. The
       generator checks the model against the results each frame was
       built to carry, and tshark's verdicts where it judges (not for the
       ICMPv4 frames, which the dissection check does not take). 355
       packets, half of them under each of two backpressure settings
   * - ``pass_tlv``
     - graph ``random``: a TLV length or limit error in a first-pass
       hop-by-hop region before the node that resumes (no resume shown),
       regions over both passes with the third and later in slots past
       byte 255, region errors in the second pass, and TCP options and a
       Geneve region in the second window. 240 packets
   * - ``pass_limits``
     - graph ``random`` on its two parsers: a resume at stage 11 (nine
       tags) and at stage 10, the header limit of 8, the tag counter limit
       of 1 and the encapsulation limits of 1 and 2 reached in the second
       pass, and tag counters carried into it. The generator asserts each
       exception among resumed walks. 168 packets
   * - ``pass_parity``
     - a cut-down ``random`` graph that fits both epochs: ``WRITE_BAD`` in
       the stage 2 extension header transitions, the stage 3 UDP
       transitions, the stage 5 inner Ethernet transitions and the Geneve
       TLV profile, each read in the second pass by resumed walks (and the
       stage 2 entries in the first pass by short ones), with ``PAR_STATUS``
       and ``PAR_COUNT`` checked. The generator asserts at least five resumed
       walks that end with ``PARITY`` per entry. Then four commits while resumed packets are
       in their second pass, each followed by an ``EPOCH`` read that must
       show the drain, a poll until it ends and at once a load of another
       graph into the old epoch, which a walk still in its second pass
       would see
   * - ``pass_mode``
     - traffic with the second pass off, on, off and on again, each
       switch written on an idle link with ``PASS_STATUS`` read before,
       the bit written twice and a commit after it, and a ``PASS_CTRL``
       write in each traffic phase that must answer ``SLVERR`` with
       ``PASS_STATUS`` bit 0 clear. Then a packet cut by the hold wait
       whose remainder is still to come, which keeps the block from being
       empty. Packets, latency per mode and the counters are checked after
       every phase
   * - ``pass_switch``
     - 60 beats of 60- to 120-byte packets in every segment, so that one
       start beat is admitted in every cycle, then the second pass turned
       on with ``Q`` in the first empty cycle, 60 more such beats, the pass
       turned off the same way and 60 beats more, with packets, latency
       per mode and the counters checked
   * - ``pass_gaps``
     - graph ``bounds``, in both configurations (``small_pass_gaps``): head
       gap packets with holds of 15 to 30 cycles, later beats held past
       the hold wait so that the second window misses bytes, every beat at
       the longest allowed gap of 15 cycles, and then the skid FIFO
       overflow rounds of ``overflow`` on back-to-back packets whose cuts
       past the window have ``C`` lines. A packet held after a later beat
       is followed by one that starts a beat of its own, so that the gap
       belongs to it alone
   * - ``pass_throughput``
     - graph ``csum`` with the second pass on: 20,000 64-byte frames back
       to back, 600 frames of 64 to 9,216 bytes at 400 Gb/s, and 2,000
       frames of 257 to 600 bytes back to back that all resume, with no
       drop and no truncation
   * - ``random_pass``
     - like ``random`` with the second pass on: random hash profiles and
       2,500 random stacks with extension headers of up to 400 bytes,
       IPv4 options and Geneve options of up to 252 bytes, cut at random
       lengths, in either segment, with MAC errors and holds of 15 and 16
       cycles. The generator asserts at least 300 resumed walks
   * - ``valid_rules``
     - every rule of the seven validators failing at its node, next to a header that passes at the same bound, in both
       segments. It checks the exception, the validator and rule fields,
       the stop node and cursor, the header count, and that the failing
       node makes no record, region, hash choice or check. The IPv6 cases
       take a multicast and a loopback source, a loopback destination and
       multicast destinations of every scope, and the VXLAN cases set each
       reserved bit alone
   * - ``valid_fragments``
     - first, middle and last IPv4 fragments and IPv6 fragment headers
       with TCP and UDP validators, whose lengths pass the IP end of the
       fragment and must not end the walk, TCP and UDP behind an IPv6
       jumbogram (payload length 0), and UDP length 0 over IPv6 and over
       IPv4, against the model
   * - ``valid_ip_length``
     - outer IPv4 and IPv6 lengths one above, equal to and one below the
       frame, in packets held whole and in packets of 257 to 9,216 bytes
       ending in either segment, an inner IP layer longer than, as long as
       and shorter than its outer one, an IPv6 jumbogram, an outer node
       past a TLV stop, truncation by the block (unverified) and MAC
       errors (no change), checking ``m_axis_tiplen`` and
       ``IP_LENGTH_BAD``
   * - ``valid_ranking``
     - a node that fails its validator together with each check that
       ranks beside it: minimum and header bounds, the length function
       minimum, profile parity and configuration errors, which win, and
       conditions, the counter and encapsulation limits, a leaf, a miss and
       the header limit, which lose. Also a TLV exception at an earlier node
       that replaces ``VALIDATION`` and clears its fields, and ``EXC[13]``
   * - ``pass_validators``
     - the second pass on: validator nodes handed over at their bound and
       checked in the second pass against the end of the second window,
       outer checks set in the first and in the second pass, an inner IP
       layer of the second pass against an outer one of the first, a
       first-pass TLV stop that discards the second pass, and
       ``VALIDATION`` at a second-pass node
   * - ``valid_refusal``
     - ``WRITE`` and ``WRITE_BAD`` of match and root entries whose
       ``min_len`` lies one below, at and above each validator's minimum,
       checking ``SLVERR`` from cycle c+1, the stored image by ``READ``,
       the digest's valid bit and ``VERSION`` (0x00010004). Each IP
       validator is written with every checksum kind code from 0 to 15, on
       entries of no epoch and on the idle-epoch entries of a second graph,
       and only its own kind is accepted. After a commit that graph parses
       through the accepted entries, with IPv4 and IPv6 roots on ports 12
       to 15 and IPv4 in IPv4 (total lengths 100 and 120 in a 200-byte
       frame) failing rule 4 at the inner node
   * - ``random_valid``
     - like ``random`` with validators on random nodes, the fields that the
       rules read spoiled at random, IP and L4 lengths drawn around the
       enclosing ends, fragments and cuts, with backpressure. An IPv4 or
       IPv6 validator is drawn only on a node of its own checksum kind

The seven validator tests and ``unit_validate`` are new in release 1.4.
All of them pass in the clean-clone runs of release 1.4 (Release 1.4 runs,
below), ``random_valid`` also on seed 2, with a latency of 52 cycles in
every packet and 90 in ``pass_validators``.

The published hash values in ``hash_rss``, ``unit_toeplitz`` and
``model_selftest`` were typed in from public code that quotes *Verifying
the RSS Hash Calculation* (Microsoft), and they agree with a separate
bit-serial computation.

On release 1.3 the twelve second-pass tests (``pass_ipv6_ext``,
``pass_bounds``, ``pass_tunnels``, ``pass_csum``, ``pass_tlv``,
``pass_limits``, ``pass_parity``, ``pass_mode``, ``pass_gaps``,
``pass_throughput``, ``random_pass`` and ``pass_edges``) and
``small_pass_gaps`` compared every metadata block, status word, L4 result
and counter with the model, over 29,000 packets of which about 5,000
resume. ``pass_edges`` hands over at stage 0 and cursor 0 and at cursors
255 and 256 with 1 to 4 bytes past the window. ``pass_csum`` holds 175
ICMPv4 ranges from bytes 274 to 454 to the end of frames of up to 9,216
bytes, zero, near zero and good. ``pass_mode`` switches the mode twice
between traffic, with a commit after each switch. The second pass is also
covered by ``unit_deep_capture``, ``unit_pass_handover`` (every cursor 0
to 256, waits of 0, 1 and 23), ``unit_pass_merge`` and the second-pass
cases of ``unit_parse_stage``, ``unit_md_assemble``, ``unit_csum_window``,
``unit_egress`` and ``unit_cfg``.

The mutant table in ``dv/mutants/mutants.tsv`` holds deliberate test bugs.
``make mutants`` plants all of them behind a run-time switch in one copy of
the tree and runs the test named in each row with that row selected, and a
mutant counts as caught only when that test fails or its cycle watchdog
fires. A row whose test is ``equiv`` is a fault that cannot change an
output of its module, and the same run proves that with Yosys and ABC
instead (``dv/mutants/equivalent.rst``).

Rows m243 to m270 were drawn in the lines that the second pass added or
changed. Each names the unit testbench of its file where one reaches the
line, and ``small_pass_gaps`` for the lane output delays of
``rpe_lane_delay``, which have no unit testbench. In runs of the switched
copy that ``make mutants`` builds, with the table cut to these rows, every
unit row but two was caught by its unit testbench, and the four lane delay
rows (m250, m253, m254, m269) were caught by assertions of the lane and
configuration checkers in ``small_pass_gaps``.
m244 is caught because ``unit_pass_handover`` checks that ``busy`` is
asserted from the handover edge until the resume slot has left. m245 is
caught once ``unit_cfg`` sends its mode writes against packets of epoch 1
as well as epoch 0, and m251 once ``unit_egress`` sends a beat in the
cycle of the mode clear.

m248 (the L4 checks that ``rpe_lane_tail`` leaves to its own checksum
unit) and m264 (its hash choice) survive ``unit_md_assemble``, whose slots
carry no check for the lane's own nodes and no enabled hash profile. Both
change the head lanes too, so they name small-configuration tests.
``small_csum_placement`` catches m248 on the L4 result (``m_axis_tl4``) of
its first packet and on the ``L4_BAD`` counter, and ``small_five_tuple``
catches m264 on the hash field of the first status word.

m262 (the bank select of ``rpe_delay_line`` with a single bank) exists only
at the small configuration. Its select of a bank that does not exist reads
bank 0 in Verilator, so no result changes, and the miter proof of the
delay line was undecided after 900 s. It is caught in
``small_csum_placement`` by ``a_sum_bank_in_range`` of
``rpe_delay_line_checker``, which asserts that both bank selects stay
inside the banks that exist. ``csum_placement`` runs at the small
configuration over a graph cut to two stages and four entries per stage
(``csum_bare``), where ICMPv4 without an IP layer is the only L4 node in
reach, so its ranges run past the head window.

Rows m295 to m315 were drawn in the lines that the 800GbE build added or
changed, with ``dv/mutants/draw_mutants.py --count 21 --seed
rpe-mutants-800g --added-since bb28854 --min-units 1``. They fall in
``rpe_deep_capture`` (8 rows), ``rpe_head_capture`` (4), ``rpe_csum_check``
(3), ``rpe_delay_line`` (3), ``rpe_stats``, ``rpe_rx_normalise`` and
``rpe_top``. Every row names a four-segment unit testbench (800GbE
build, above), ``unit_ingress`` or ``equiv``. In a run of
``dv/mutants/run_mutants.sh`` on 19 of these rows (``MUTANTS_JOBS=3``,
``MUTANTS_VERILATOR_JOBS=2``), 17 were caught, m298 was proved and m301
survived ``unit_deep_capture_800g``. m301 then became an ``equiv`` row and
is proved, with m298 and m310, at all four configurations
(``equivalent.rst``). m312 was entered as ``equiv``, and the proof found it
to differ, so it names ``unit_ingress``.

.. list-table::
   :header-rows: 1
   :widths: 34 26 40

   * - test
     - rows
     - result
   * - ``unit_deep_capture_800g``
     - m297, m299, m303, m304, m308, m309, m311
     - caught
   * - ``unit_ingress_800g``
     - m296, m302, m305
     - caught
   * - ``unit_ingress``
     - m312
     - caught by the deep capture checker
   * - ``unit_csum_check_800g``
     - m295, m313, m315
     - caught
   * - ``unit_egress_800g``
     - m306, m314
     - caught
   * - ``unit_csum_check_small_800g``
     - m307
     - caught
   * - ``unit_stats_800g``
     - m300
     - caught
   * - ``equiv``
     - m298, m301, m310
     - proved at all four configurations

m300 counts a walk report in a cycle without ``advance``. It survives
``unit_cfg_800g``, which ties ``advance`` high, and ``unit_stats_800g``
catches it. m307 turns off the write of the delay line's only bank, which
exists only at the small configuration. It survives ``unit_egress_800g``,
whose line has two banks, and ``unit_csum_check_small_800g`` catches it.

m298 sets the truncation flag of a last-segment window that has no end.
The head reads that flag only together with the end flag, which the same
arm clears, so no output changes. m301 is a default of the held-segment
count in the deep capture of the last pair of segments (pair 1 at four
segments, the only pair at two), where no deep segment lies in a packet's
start beat. There ``held_a`` is tied low and the write count never reads
the held count, so no output changes either. slang cannot take
``rpe_deep_capture`` as its top, because of its interface port ``deep``,
so ``prove_row.py`` reads it through a wrapper.

Specification cross-reference
=============================

Each rule of the interface specification below was traced to the tests
that reach it, by reading the generator, the testbench and the unit
testbenches. A top-level test compares every packet's metadata block,
status word, data and latency with the model, so it checks a rule only
when its stimulus reaches the case, which the table states. Rules not
listed were not traced.

.. list-table::
   :header-rows: 1
   :widths: 46 54

   * - rule
     - test
   * - normalisation rules 1 and 2, counts of 0 and above 128
     - ``unit_ingress``, ``rx_framing``
   * - normalisation rule 3, skid FIFO full
     - ``unit_ingress``, ``overflow``
   * - normalisation rule 4 and the ``HOLD_WAIT`` boundary
     - ``unit_ingress``, ``hold`` (15 and 16 idle cycles after a start
       beat), ``rx_framing`` (after a later beat, the remainder dropped
       and not counted as stray)
   * - segment 1 window, look-ahead, head gap flag
     - ``unit_ingress``, ``hold``, ``five_tuple``
   * - window length, held whole, full window, MAC error flag
     - ``bounds`` (250 to 1,000 bytes), ``runt``, ``random``
   * - transmit framing, bytes past an end, zero metadata off a start
     - every top-level test (monitor)
   * - transmit count 1 to 128, count, MAC error and port zero where not
       meaningful
     - every top-level test (monitor), ``rx_framing`` (counts of 0 and
       above 128 received)
   * - backpressure, a receiver that waits for ``tvalid``
     - ``five_tuple``, ``gre_ipv6_tcp``, ``stats``, ``features`` (``bp_mode`` 1),
       ``unit_egress``
   * - receive accepted while frozen
     - ``overflow``
   * - latency of 52 unstalled cycles
     - every top-level test
   * - node checks 1 to 6 and 8 to 10 in order
     - ``unit_parse_stage``, ``features`` (node ``prec``: a bound before a
       condition, a condition before the counter, the counter before the
       encapsulation limit)
   * - a length below ``min_len`` gives ``LENGTH`` whatever the window
     - ``features`` (nodes ``len15``, ``len3s``, ``prec`` in 400-byte packets)
   * - length function field sizes, mask shift, swap, multiplier
     - ``unit_parse_stage``, ``features`` (one to four bytes), ``bounds``
       (two-byte swap)
   * - flag fields, prefix-sum offsets, ``FLAG`` records
     - ``gre_flags``, ``features`` (value other than the mask)
   * - conditions, first failing code, ``negate``
     - ``exceptions``, ``features``
   * - counters, decrement at zero, clear, limit
     - ``unit_parse_stage``, ``exceptions``, ``qinq``, ``features``
       (decrement and clear)
   * - encapsulation depth, frames, ``encap_limit``
     - ``exceptions`` (limits 1 and 2), ``features`` (0 and 3), ``vxlan``,
       ``geneve``, ``random``
   * - header limit, 0 and above 12 taken as 12, the twelfth node
     - ``exceptions`` (0 and 3), ``features`` (1, 2, 12 and 13)
   * - a miss at the header limit gives ``NO_TRANSITION``
     - ``features``
   * - overlay node
     - ``unit_parse_stage``, ``features``
   * - parity of the matched action at the header limit
     - ``parity``
   * - a stage's match entries are checked only by a lookup at that stage
     - ``parity_capture`` (an entry that is not the hit), ``features`` (a
       leaf and a failing node at the stage meet no error)
   * - records: sources, immediates, clipping at the area end
     - ``unit_md_assemble``, ``features``, ``tlv_options``
   * - TLV walk steps 1 to 6, pads, end of list, count limit
     - ``unit_tlv``, ``tlv_options``, ``tlv_errors``, ``tlv_bounds``,
       ``tlv/tlv`` proofs
   * - first two regions parsed, others in status slots
     - ``tlv_options``, ``tlv_errors``
   * - a TLV exception replaces the end of the stage walk
     - ``tlv_errors``, ``parity_tlv_stop``
   * - every exception code
     - ``exceptions``, ``tlv_errors``, ``parity``
   * - root by port, lowest index first
     - ``exceptions`` (ports without a root), ``features`` (a root of
       every port listed last)
   * - root parity gives ``PARITY`` on any port, lowest failing index
     - ``features``
   * - ternary match, lowest index wins, key width
     - ``unit_xmatch``, ``features`` (three-byte key), ``vxlan`` and
       ``random`` (no key)
   * - entry images and ``READ``
     - ``five_tuple``, ``parity``, ``unit_cfg``
   * - unmapped and read-only addresses, ``SLVERR``
     - ``unit_cfg``, ``stats``, ``features``
   * - address bits 1:0 and ``wstrb`` ignored
     - ``features`` (address bits), every top-level test (random ``wstrb``)
   * - table commands out of range, ``WRITE`` on an active member
     - ``unit_cfg``, ``digest`` (match stages 12 to 15)
   * - commit at c+4, both packets of a beat in one epoch
     - ``unit_cfg``, ``commit``, ``commit_offsets``
   * - drain responses
     - ``unit_cfg``, ``drain``, ``commit``
   * - parity capture, ``PAR_STATUS``, ``PAR_COUNT``, ``irq``
     - ``parity_capture``, ``par_clear``, ``parity_tlv_stop``
   * - statistics counters and ``STATS_CTRL``
     - ``stats``, ``unit_stats``, every top-level test (end check)
   * - twelve visits per walk on both lanes in every cycle
     - ``features``
   * - steering hash bit order, the published receive-side scaling values
     - ``hash_rss``
   * - hash areas base, frames 0 to 2, and the current frame at depths 0 to 2
     - ``hash_areas``, ``random``
   * - profile choice by the last passed node up to the stop point, TLV
       stops included, its depth after its own raise
     - ``hash_areas``, ``hash_tunnel``, ``random``
   * - current frame of the choosing node's depth after a stop past it
     - ``hash_tunnel`` (no transition, truncation by the head gap and by
       the next start, header and counter limits)
   * - a profile without fields, a walk without a profile
     - ``hash_rss``
   * - hash profile parity and membership checked at its node
     - ``hash_parity``, ``hash_config``
   * - hash profile limits refused with ``SLVERR``, disabled fields not
       checked and not hashed
     - ``hash_config``
   * - hash profiles across a commit
     - ``hash_commit``
   * - hash profiles in the digest
     - ``digest`` (graphs ``hash_rss`` and ``hash_tunnel``)
   * - digest
     - ``digest``, ``unit_digest``
   * - reset under traffic, access in the first cycle after it
     - ``reset``, ``reset_seed2``, ``stats``, ``digest``, ``unit_cfg``,
       ``unit_ingress``

Coverage
========

``make coverage`` builds the top-level testbench a second time, into
``build/cov``, with Verilator line and branch counters (``--coverage-line``)
and the cover points and covergroups (``--coverage-user``). Every
top-level test of ``make test`` runs against that build on the same
stimulus and seed, two at a time. Each unit testbench is then built with
the same counters and run alone. A top-level run is given ``+finish``, so
that a passing run leaves through ``$finish`` and writes its data file.
``verilator_coverage`` merges the data files of the runs that passed, and
``dv/coverage/coverage_report.py`` prints the figures of every file in
``rtl/`` and their total, taken from the design unit report of
``verilator_coverage``, then the cover points, then every covergroup
bin that was never hit. A run that fails still fails the target, and the
report names it.

Verilator counts a line point for every statement block and every case
item, and a branch point for each arm of an ``if`` (a missing ``else``
included) and of a conditional operator. The bound checkers
(``rtl/*_checker.sv``) and the testbench are not counted. Counts are added
per source location rather than per instance, so a line counts as hit when
any instance of its module, in any testbench, reaches it. A file of
``rtl/`` that holds procedural code but has no points at all is reported
as not elaborated by any testbench. A file of instances and continuous
assignments only has no points, and is listed as such. Annotated
sources are written to ``build/cov/annotated``, where ``%000000`` marks a
point never reached.

Note that Verilator 5.052 never counts the ``if`` arm of a function that
leaves that arm through ``return`` (``ptr_next`` in ``rpe_skid_fifo`` and
``normalised_count`` in ``rpe_rx_normalise``). The block count minus the
``else`` count in the annotated source shows how often the arm was taken.
These points are left in the figures as missed, because exclusions are
kept for points the design cannot reach.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - figure
     - target
   * - line points of ``rtl/``
     - at least 90% hit in total, and at least 80% in every file
   * - branch points of ``rtl/``
     - at least 90% hit in total, and at least 80% in every file
   * - modules of ``rtl/`` with procedural code
     - every one elaborated by the top-level or a unit testbench
   * - cover points and covergroup bins
     - every one hit at least once

The cover points are the ``cover property`` statements of the bound
checkers, and the report lists each with its hit count. Verilator adds the
counts of every instance of a cover point into one figure, so ``c_hit``
counts the hits of both lanes in all twelve stages.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - cover point
     - condition
   * - ``rpe_ingress_checker``, ``c_head``
     - a head handed to a lane
   * - ``rpe_ingress_checker``, ``c_look``
     - a skid FIFO read without a pop (look-ahead)
   * - ``rpe_ingress_checker``, ``c_full``
     - the skid FIFO full
   * - ``rpe_ingress_checker``, ``c_close``, ``c_expire``
     - a window close, and one forced by the hold wait expiring
   * - ``rpe_xmatch_checker``, ``c_hit``, ``c_parity``
     - a transition hit, and a lookup that meets a parity error
   * - ``rpe_egress_checker``, ``c_stall``
     - a refused output beat
   * - ``rpe_cfg_checker``, ``c_commit``, ``c_commit_refused``
     - a commit taken, and a commit written during a drain
   * - ``rpe_digest_checker``, ``c_refused_start``, ``c_done``
     - a digest request that is not started, and a finished digest
   * - ``rpe_par_capture_checker``, ``c_two_reports``
     - parity reports from both lanes in one cycle
   * - ``rpe_par_capture_checker``, ``c_clear_error_with_report``,
       ``c_clear_overflow_with_report``, ``c_clear_count_with_report``
     - a clear of the error bit, of the overflow bit alone while the
       error bit is set, and of ``PAR_COUNT``, each in the cycle of a report
   * - ``rpe_par_capture_checker``, ``c_overflow_alone``
     - the overflow bit set with the error bit clear and ``irq`` asserted
   * - ``rpe_stats_checker``, ``c_full_rate``, ``c_carry``
     - a visit from each of the 24 stage slots of both lanes in one
       cycle, and a carry out of the low 32 bits of a counter
   * - ``rpe_parse_stage_checker``, ``c_handover``, ``c_resume_below``
     - a walk handed over to the second pass, and a second-pass slot
       passing a stage below its resume stage
   * - ``rpe_deep_capture_checker``, ``c_write_at_bound``,
       ``c_read_at_bound``
     - a deep segment written in the last cycle allowed after allocation,
       and an entry read in the first cycle at which it must be complete
   * - ``rpe_deep_capture_checker``, ``c_zero_half``, ``c_reuse``
     - the second half of an entry zeroed by a packet that ends in its
       first deep segment, and an entry allocated again
   * - ``rpe_egress_checker``, ``c_resumed_leaves``
     - a resumed packet leaving the egress
   * - ``rpe_pass_handover_checker``, ``c_lane_1``, ``c_window_end``
     - a walk handed over from the second head lane, and one handed over
       at a cursor of 256, the end of the head window
   * - ``rpe_pass_handover_checker``, ``c_deep_cut``, ``c_second_short``
     - a second window built from a cut deep capture, and one of a
       packet that ends inside the second window

Covergroups
-----------

The covergroups of ``dv/tb/rpe_tb_coverage.sv`` are sampled in the
top-level testbench. Framing is sampled at both stream ports on every
valid beat. Every other group is sampled once per packet, when the monitor
takes its start segment, from the status word at the port and, for what
the ports do not show, from the packet's ``V`` line for the epoch it
carries. A packet counts as stalled when ``dut.advance`` was low in any
cycle from its admission up to that start segment. Crosses are plain,
because Verilator ignores ``binsof``, and Verilator's
``get_coverage()`` returns 0, so the bins are read from the data file.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - group
     - sampled value
     - crosses
   * - ``cg_framing``
     - port (receive or transmit), segment, and start, end or both in
       that segment. A receive beat is stalled when ``dut.advance`` is
       low, a transmit beat when ``m_axis_tready`` is low.
     - port by segment by framing by stall
   * - ``cg_packet``
     - lane, exception code 0 to 13 and encapsulation depth from the
       status word, with depth 3 for an ``ENCAP_LIMIT`` at depth 2 (a
       fourth encapsulation), and the epoch bit
     - exception by lane by stall, exception by epoch, depth by stall,
       depth by epoch
   * - ``cg_gre``
     - C, K and S of the first GRE node passed, all eight combinations
     - flags by stall, flags by epoch
   * - ``cg_tlv``
     - length format of each parsed TLV region (IPv6, TCP, Geneve
       options), and a Pad1, a PadN, an end of list or a zero-length
       Geneve option as the region's last TLV
     - format by stall, format by epoch, last TLV by stall, last TLV by
       epoch
   * - ``cg_commit``
     - admission at c to c+5 of the latest commit, with or without a
       freeze in the three unstalled cycles before it, and the epoch
     - offset by freeze, offset by epoch
   * - ``cg_checksum``
     - sampled with the end segment instead: that segment, the two L4
       results of ``m_axis_tl4``, the two IPv4 header results of the
       status word and the IP length result of ``m_axis_tiplen``
     - first L4 result by end segment, IP length result by end segment
   * - ``cg_validation``
     - walks ended by ``VALIDATION``: the validator 1 to 7 and each of its
       17 rules from the status word, and the lane
     - validator by lane
   * - ``cg_hash``
     - hash valid bit of the status word, lane, stall
     - valid by lane, valid by stall
   * - ``cg_hash_profile``
     - hash profile index 0 to 7 of a packet with a hash, and the epoch
     - profile by epoch
   * - ``cg_hash_area``
     - each area code (base, frame 0 to 2, current frame) read by an
       enabled field of the packet's profile, from its ``H`` line
     - area by lane
   * - ``cg_hash_depth``
     - the choosing node's depth 0 to 2 when a field reads the current
       frame, and whether the walk ended deeper than that node
     - none, because a choosing depth above the final depth cannot occur
   * - ``cg_pass``
     - mode bit in force at admission, resumed flag, lane, and the
       exception as none, ``LENGTH``, ``TRUNCATED`` or another code
     - exception by mode, resumed by lane
   * - ``cg_resume``
     - resumed packets only: resume stage 0 to 11, resume cursor (0, 1 to
       127, 128 to 239, 240 to 254, 255, 256), second window length n2
       from the sent length (1, 2 to 63, 64 to 255, 256), exception
       class as in ``cg_pass``, lane and stall
     - exception by lane, exception by stall, cursor by lane

Exclusions
----------

A point is excluded only when the design cannot reach it, for example the
``default`` item of a case that decodes every value. Each exclusion is one
line of ``dv/coverage/exclusions.txt``, giving the file and line, the
Verilator point kind (``block``, ``if``, ``else``, ``elsif``, ``case``,
``cond_then`` or ``cond_else``) and the reason:

.. code-block:: text

   rtl/rpe_example.sv:120 case  the state register holds one of four encoded states

The target fails when an exclusion names no point, because the line has
moved, and when an excluded point is hit.

The file holds four exclusions. The ``else`` arm of the part bound in
``rpe_md_assemble`` (line 70) is taken only when the rule records do not
divide evenly into the parts, and the 48 records of 12 stages of 4 rules
fill the 4 parts of 12 records each. The other two are the body and the
loop body of ``level_count`` in ``rpe_csum_compress`` (lines 16 and 21).
The function only sets the ``LEVELS`` parameter, so it is evaluated at
elaboration and no simulation calls it.
The fourth is the ``else`` arm of the ``advance`` test under
``pass_clear`` in ``rpe_delay_line`` (line 183). The clear follows a
``PASS_CTRL`` write by one cycle, and the write is accepted only while the
block is empty, so ``m_axis_tvalid`` was low and ``advance`` is high when
the clear arrives.

Results
-------

The target fails when a build, a vector generator or a run fails, when a
data file is missing, and when a line of the data or of the
``verilator_coverage`` report cannot be parsed. Otherwise it prints the
figures and the cover points, and ends with ``coverage: target met``.
When any figure of the table above is not reached, it ends with
``coverage: target MISSED`` and the figures missed, and exits nonzero.

.. list-table::
   :header-rows: 1
   :widths: 14 14 15 15 14 14 14

   * - figure
     - target
     - release 1.4
     - release 1.3
     - release 1.2
     - release 1.1
     - release 1.0
   * - line points of ``rtl/``
     - 90% in total, 80% in every file
     - 723 of 724 (99.9%), lowest ``rpe_lane_delay`` at 13 of 14 (92.9%)
     - 689 of 690 (99.9%), lowest ``rpe_lane_delay`` at 13 of 14 (92.9%)
     - 604 of 604 (100.0%), every file at 100%
     - 557 of 557 (100.0%), every file at 100%
     - 429 of 429 (100.0%), every file at 100%
   * - branch points of ``rtl/``
     - 90% in total, 80% in every file
     - 729 of 734 (99.3%), lowest ``rpe_lane_delay`` at 10 of 12
       (83.3%)
     - 697 of 702 (99.3%), lowest ``rpe_lane_delay`` at 10 of 12
       (83.3%)
     - 556 of 559 (99.5%), lowest ``rpe_par_capture`` and
       ``rpe_skid_fifo`` at 13 of 14 (92.9%)
     - 520 of 523 (99.4%), the same lowest files
     - 408 of 411 (99.3%), the same lowest files
   * - exclusions
     - each with a reason
     - 4
     - 4
     - 3
     - 3
     - 1
   * - modules with procedural code
     - every one elaborated
     - every one
     - every one
     - every one
     - every one
     - every one
   * - cover points
     - every one hit
     - 30 of 30
     - 30 of 30
     - 19 of 19
     - 19 of 19
     - 19 of 19
   * - covergroup bins
     - every one hit
     - 492 of 492
     - 433 of 433
     - 353 of 353
     - 291 of 291
     - 267 of 267

Three branch points are not reached. Two are the ``return`` arms of
``ptr_next`` in ``rpe_skid_fifo`` (line 139) and ``normalised_count`` in
``rpe_rx_normalise`` (line 258), which Verilator never counts, as noted
above. The third is the saturation of ``PAR_COUNT`` in
``rpe_par_capture`` (line 85). It is reachable, but only after 2\ :sup:`32`
parity reports, and ``PAR_COUNT`` can only be written to zero, so no test
reaches it and it is left in the figures as missed.

The release 1.1 run covered its 40 top-level tests and 12 unit
testbenches, all passing, and took 1 h 25 min on the loaded build machine,
of which 1,613 s went to the top-level coverage build. The release 1.2
run covered its 46 top-level tests and 13 unit testbenches, all passing,
and took 1 h 35 min beside other builds and proofs, of which 1,807 s went
to the top-level coverage build. In that run the steering hash files
(``rpe_toeplitz``, ``rpe_hash_check``, ``rpe_table_ctrl``) and the changed
``rpe_parse_stage`` and ``rpe_lane_tail`` were at 100% of lines and
branches, and ``rpe_csum_fields``, ``rpe_hdr_view`` and ``rpe_ingress`` had
no point, because they hold continuous assignments and instances only.

The release 1.3 run (tree 343bdd6, which differs from the release only in
documents) covered its 58 top-level tests and 16 unit testbenches, all
passing, and took 1 h 46 min and 12,848 CPU seconds with
``COV_VERILATOR_JOBS=4 COV_PARALLEL=4 COV_UNIT_PARALLEL=2`` beside the
randomized runs of seeds 6 to 20, of which 978 s went to the top-level
coverage build. It counted the four cover points of
``rpe_pass_handover_checker``, 22 of 22 bins of ``cg_pass`` and 58 of 58
of ``cg_resume``. Two of its five missed branch points and its one missed
line are in the function ``section_delay`` of ``rpe_lane_delay``, which
runs only while the design is elaborated and so is never counted. The
other three are those described above.

The release 1.4 run (tree 9128508) covered its 65 top-level tests and 17
unit testbenches, all passing, and took 21 min 31 s and 83.6 CPU minutes
with ``COV_VERILATOR_JOBS=6 COV_PARALLEL=6 COV_UNIT_PARALLEL=6`` on six
cores beside a 2-core CI run. ``rpe_validate`` is at 25 of 25 lines and
18 of 18 branches, ``cg_validation`` at 40 of 40 bins, and the IP length
bins of ``cg_checksum`` are all hit. An earlier run on tree b87b3cb missed
the bin of an unverified IP length result in segment 0, which the open
packets at the end of ``valid_ip_length`` were added to reach. The missed
points are those of release 1.3.

On the loaded build machine the release 1.0 target took 78 minutes before
``exception_lanes`` was added, and the top-level coverage build 1,438 s of
it. Verilator itself took about 3
minutes, and most of the rest went to the C++ compile of the construction
code (Verilator's slow code), whose last group alone took about 13 minutes
at ``-O1``. The unit coverage builds compile at Verilator's default ``-Os``
in one group each, and the build of ``unit_md_assemble`` took 17 minutes.

Coverage of the 800GbE build
----------------------------

``make coverage-800g`` (the same as ``make coverage COVERAGE_SEGMENTS=4``)
measures the small 800GbE build, built with ``RPE_CONFIG_SMALL`` and
``RPE_CONFIG_800G`` into ``build/cov_x4s``. It runs the top-level tests of
``X4S_TESTS`` on the stimulus of ``RPE_CONFIG=small RPE_SEGMENTS=4``, and
the unit testbenches whose directory ends in ``_800g`` (800GbE build,
above). The build, the runs, the merge,
the report script and the failure rules are those of ``make coverage``.
The report counts only the files that the 800GbE build changed, listed in
``COV_800G_FILES``, and gives their total as the block figure. It then
lists every point of those files never hit.

The cover points and covergroup bins are printed as for ``make coverage``
but do not decide the target, because the 800GbE test set leaves out the
tests of the TLV engine, flag fields and validators. The target is
90% of lines and of branches over the listed files, 80% in every one of
them, and every listed file with procedural code elaborated.

A line of ``dv/coverage/exclusions.txt`` that begins with ``400g`` or
``800g`` applies to that report only, for a point that one build can
reach and the other cannot. A line without it applies to both. Exclusions
of files outside ``COV_800G_FILES`` are not checked by the 800GbE report.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - file
     - lines
     - branches
     - points missed
   * - ``rpe_par_capture``
     - 8 of 8 (100%)
     - 11 of 14 (78.6%)
     - a parity report (lines 57 and 91) and the ``PAR_COUNT``
       saturation (line 96)
   * - ``rpe_deep_capture``
     - 19 of 19 (100%)
     - 61 of 62 (98.4%)
     - the ``return`` arm of ``position_carried`` (line 372)
   * - ``rpe_rx_normalise``
     - 15 of 15 (100%)
     - 25 of 26 (96.2%)
     - the ``return`` arm of ``normalised_count`` (line 263)
   * - ``rpe_skid_fifo``
     - 3 of 3 (100%)
     - 13 of 14 (92.9%)
     - the ``return`` arm of ``ptr_next`` (line 140)
   * - ``rpe_cfg``, ``rpe_csum_check``, ``rpe_delay_line``,
       ``rpe_egress``, ``rpe_epoch_ctrl``, ``rpe_head_capture``,
       ``rpe_match_bank``, ``rpe_stats``, ``rpe_top``, ``rpe_xmatch``
     - 175 of 175 (100%)
     - 145 of 145 (100%)
     - none
   * - total of the listed files
     - 220 of 220 (100%)
     - 255 of 261 (97.7%)
     - target missed in ``rpe_par_capture``

The table gives the run of ``make coverage-800g`` on the merge of the
800GbE work. Fifteen of the 16 ``X4S_TESTS`` passed, and all five
four-segment unit testbenches (``cfg``, ``csum_check``, ``deep_capture``,
``egress`` and ``ingress``). ``x4_pass_pairs`` failed on the admission
check of its start beats, so its points are not in the figures and the
target fails for that reason as well. One exclusion applies (the
``rpe_delay_line`` clear arm, line 185). 21 of 31 cover points and 324 of
656 covergroup bins were hit. ``c_write_at_bound`` of the deep capture
checker is among the cover points missed. ``unit_stats_800g`` and
``unit_csum_check_small_800g`` were added after this run and are not in
its figures.

``c_write_at_bound`` cannot be hit with four segments per beat. It waits
for a deep segment written 2 × ``HOLD_WAIT`` - 1 cycles after its entry is
allocated, the bound of two segments per beat, where the deep bytes of a
start in segment 1 lie two beats after the start beat and each beat can
wait ``HOLD_WAIT`` - 1 idle cycles. With four segments the deep bytes lie
in the start beat or the next one, so only one such wait falls between the
window close and the last deep write. ``unit_deep_capture_800g`` (``make
test``) sends a packet from every start segment with ``HOLD_WAIT`` - 1 idle
cycles after every beat, the slowest stream the receive port allows, and
prints the first complete read at 2 cycles after the window close from
segment 0 and 17 from segments 1 to 3, against the bound of 33, which
``unit_deep_capture`` requires its two-segment stream to reach exactly. No
stimulus was added for this
point, and it stays missed in ``make coverage-800g``.

``rpe_ingress`` has instances and continuous assignments only, and
``rpe_pkg`` is a package, so neither has points. The ``return`` arms are
those that Verilator never counts, as in the 400GbE figures. The
``PAR_COUNT`` saturation needs 2\ :sup:`32` reports, as in the 400GbE
build.

The unit testbench of ``rpe_cfg`` ties every report to zero, so only a
top-level test can raise a parity event in ``rpe_par_capture``. At the
small configuration ``parity``, ``parity_capture`` and ``par_clear`` load
``gre_small`` in place of ``gre_ipv6_tcp``, which does not fit four entries
per stage, and all three are in ``X4S_TESTS``. In the small 800GbE build
``parity_capture`` and ``par_clear`` send one packet per lane in one beat,
so all four lanes report in the same cycle, and ``parity`` sends walks that
meet a bad entry in every segment. The table above was measured before
these tests were added, and ``make coverage-800g`` has not been run on
them. ``valid_ip_length`` still does not fit, which leaves the IP length
bins of ``cg_checksum`` unhit in this build.

Continuous integration
======================

``.ci/run`` runs on a clean clone, as root and with an empty home
directory. It installs ``tshark``, ``ccache`` and ``rsync`` from the Debian
packages and scapy from PyPI, and fails when a tool of the flow is missing.
It runs ``make lint elab test TEST_SEEDS=2`` with the three targets side
by side, so the randomized tests of both builds run again on seed 2 in the
make of the test stage, on the testbenches that it builds, and then
``make mutants``.
The seed 2 summary and the mutant summary are printed next, and the test
summary ``N passed, N failed`` closes the output. A failed run on seed 2 fails CI
unless ``dv/known_failures.txt`` lists it. When the test stage leaves no
top-level testbench, every top-level run of seed 2 fails and so does the
step.

Make runs as many jobs as ``nproc`` reports. Each Verilator build gets half
of them, and at least two, so that the unit and top-level builds of the test
stage fit in 24 GB side by side. The small 800GbE testbench is built in the
test stage beside the small 400GbE one, and the full-size 800GbE build is
linted and elaborated but not simulated.

Compiler cache
--------------

Every Verilator build compiles through one ccache in ``build/ccache``
(``OBJCACHE=ccache``), and so does the switched copy under
``build/mutants``. Paths are hashed relative to the tree
(``CCACHE_BASEDIR``). The unit testbenches turn Verilator's file grouping
off and split its output at 4,000 statements per file and per function
(``--output-groups 0 --output-split 4000 --output-split-cfuncs 4000``), so
a change to the logic of a module recompiles only the files that hold its
code. Every generated file includes the precompiled header, which holds
the class headers and the symbol table, so a change that adds or removes a
variable of the model compiles the whole testbench again. The top-level
testbench keeps the default grouping, one file per build job, because its
sources are named by absolute path, which the generated code repeats in
its messages, so a copy would miss the cache there in any case. The mutant
copy builds no full-size top-level testbench.

The switched copy adds a variable to every unit testbench (the row of
``rpe_mutant_pkg``), and its switches change the root class, so no file of
a unit build in the copy hits the entries of the product, although about
half of the files are equal (17 of 31 in ``unit_egress``, 62 of 95 in
``unit_cfg``). The only hits are the three objects of the Verilator
runtime, which every build compiles alike. With a cache of their own,
``unit_egress`` and ``unit_xmatch`` built in the copy after the product hit
6 of 101 compiler runs.

Top-level testbench build
-------------------------

Verilator inlines every module into the root class of the model unless
told otherwise, so each of the 36 parse stages and three lane tails was
compiled as its own copy of the code, in as many translation units as
build jobs. ``dv/tb/tb_build.vlt`` keeps ``rpe_parse_stage``,
``rpe_lane_tail``, ``rpe_xmatch``, ``rpe_lane_delay``, ``rpe_ingress``,
``rpe_egress``, ``rpe_cfg`` and ``rpe_pass_handover`` as classes of their
own (``no_inline``). Instances of one parameter set then share one class,
so the two head lanes share their stage and tail code and the twelve
transition match units share theirs. ``dv/tb/run_top.sh`` and the coverage
build read the file ahead of the sources. The RTL is not changed by it.

The full-size build was measured at four jobs on the same tree, beside
other builds. Without the file it generated 664 MB of C++ and took 3,564 s
of CPU time (Verilator about 280 s), and its longest compiler job ran for
about 25 minutes. With the file it generated 357 MB and took 2,120 s
(Verilator 268 s, compiler 1,851 s in 12 min 39 s). ``random`` took 109 s
and 144 s of CPU time on the two builds, and ``parity`` 512 s and 442 s,
so the simulation cost is about the same. A stage number passed as a tied
port instead of the ``STAGE`` parameter was also tried. Without the file
it brought the build to 2,776 s, but with the file the general stage
(whose own entries are selected by the port) grew to 112 MB of C++ for the
head lanes alone, 550 MB in all, so the parameter was kept.

Elaboration checks
------------------

``make elab`` runs the jobs below in parallel, each a separate Yosys run
through ``read_slang`` and ``syn/elab.ys``. Every module is checked for
latches, combinational loops, and undriven or multiply driven nets in
exactly one job, with the modules that another job checks cut out as black
boxes.

.. list-table::
   :header-rows: 1
   :widths: 24 36 40

   * - job
     - top
     - cut out
   * - ``top``
     - ``rpe_top``
     - ``rpe_md_assemble``, ``rpe_parse_stage``, ``rpe_tlv``
   * - ``md_assemble``
     - ``rpe_md_assemble``
     - ``rpe_md_merge``
   * - ``md_merge_part``
     - ``rpe_md_merge``, 12 leaves, 3 marks
     - none
   * - ``md_merge_region``
     - ``rpe_md_merge``, 16 leaves, 1 mark
     - none
   * - ``tlv``
     - ``rpe_tlv``
     - none
   * - ``parse_stage_0``
     - ``rpe_parse_stage``, ``PASS`` 0, each ``STAGE``
     - none
   * - ``parse_stage_1``
     - ``rpe_parse_stage``, ``PASS`` 1, each ``STAGE``
     - none
   * - ``top_800g``
     - ``rpe_top`` with ``RPE_CONFIG_800G``
     - ``rpe_md_assemble``, ``rpe_parse_stage``, ``rpe_tlv``

The jobs of the 800GbE build are listed apart in ``ELAB_800G_JOBS`` and run
beside the others. The four-segment build changes no module that a job
cuts out, so only its top is read again, and a change of ``SEGMENTS`` must
keep it that way or add the cut module's own job to that list.

Almost all the time of a flat read goes into ``read_slang`` over the merge
trees and the parse stages, and into ``check`` over the netlist they leave.
A flat read of ``rpe_md_assemble`` holds six merge trees and took 366 s of
CPU time on a quiet machine (236 s in ``read_slang``, 125 s in ``check``),
and the part merge alone takes 87 s. The two parameter sets are those of
the part and region merges at the full configuration, and they must follow
a change of ``STAGES``, ``RULES``, ``TLV_ENGINES`` or ``TLV_RECORDS``. The
top holds 36 parse stages in 24 parameter sets (each ``STAGE`` of the two
head lanes, ``PASS`` 0, and of the second-pass lane, ``PASS`` 1) and three
TLV engines of one set. The two parse stage jobs read their 12 sets one
after another, and take the stage count from ``CONFIG_STAGES`` of the full
configuration in ``rpe_pkg``.

No loop can pass through a cut. The ``tlv``, parse stage and
``md_assemble`` jobs assert with ``select`` that no output of ``rpe_tlv``,
``rpe_parse_stage`` or ``rpe_md_assemble`` lies in the combinational cone
of an input. ``rpe_md_merge`` is combinational from every input to both
outputs, so its own jobs cannot make that check. The ``md_assemble`` job
asserts instead that the combinational cone of every merge tree output
holds no merge tree input and no output of ``rpe_md_assemble``, which is to
say that every output of its merge trees is registered. ``rpe_lane_tail``
fails the input to output check (its ``engine_region`` follows its
``slot`` input), so it stays in ``top``.

The cone is taken at wire level through the combinational cells only. A
module instance is not crossed, which the checks above allow for, and
neither is an asynchronous memory read. No module that a job cuts out
holds a memory.
``make elab ELAB_JOBS=flat`` still reads the whole design in one run.

Mutant run
----------

``make mutants`` plants every row of the table in one copy of the tree,
``build/mutants/tree``, behind a switch that exists only in that copy. The
part of the line that differs is widened until the old and the new part are
both whole expressions (whole tokens, a parenthesized group, the condition
of an ``if``, ``case`` or ``?:``, or the right-hand side of an assignment),
and the line then selects between them by the row number. Row m016, for
example, becomes ``p2_end[((rpe_mutant_pkg::row == 32'd16) ? (1) : (0))]``.
A line that is one whole procedural statement with a changed target is
switched as ``if (rpe_mutant_pkg::row == 32'd<N>) <new> else <old>``
instead. The package ``rpe_mutant_pkg`` (``dv/mutants/rpe_mutant_pkg.sv``)
reads the row once from the plusarg ``+rpe_mutant=<N>`` and holds 0 without
it. It is written into the copy only, first in ``rtl/rpe.f`` and in every
unit ``files.f`` that lists RTL sources itself. ``dv/mutants/switch_rows.py``
plants the rows and elaborates the switched copy with slang, once as the
400GbE build and once with ``-DRPE_CONFIG_800G``. A row that
cannot be switched, two rows on one line of a file, a short or unreadable
row and a switched copy that does not elaborate in either build each stop
the run. When the copy does not elaborate, each row is elaborated alone in
both builds, and every row that fails is named with its build so that it
can be rewritten. ``--apply-only`` stops after this
check.

Every test that a row names must have passed in the test stage, whose logs
are read from ``build/results`` (or from the folder in
``MUTANTS_BASELINE``). A test without a log there is run on the tree first.
Each of these tests is then built once in the copy and run with no row
selected, and it must pass, which checks the switches themselves. Every row
is then a single run of the testbench already built, with ``+rpe_mutant=<N>``
added through the ``SIM_PLUSARGS`` variable that the Makefile, the unit
Makefiles and ``dv/tb/run_top.sh`` append to the simulator's arguments.
``MUTANTS_JOBS`` rows run side by side, and no row builds anything. Row
runs also get ``+stop_on_failure``, which every unit testbench except
``root_lookup`` (a combinational lookup that runs in under a second) reads.
The testbench then checks its mismatch count on every clock edge and, once
it is not zero, prints its ``TEST <name> FAIL`` line and ends through
``$fatal``, because a row is decided by its first failure. The cycle
watchdogs and the final checks are unchanged, and runs with no row selected
never get the plusarg, so they still run in full. A unit
Makefile with a ``rerun`` target (``parse_stage``) runs its rows on the
vectors that the copy's run with no row wrote, on the same seed, because its
stage model takes about 22 s of CPU time per run. A row named
``small_<test>`` runs the small configuration's testbench of the copy, and
a row named ``x4s_<test>`` the small 800GbE testbench of the copy
(``build/x4s/top``, with the stimulus in ``build/x4s/tests``).

Rows whose test is ``equiv`` are not switched. ``dv/mutants/prove_row.py``
proves each of them at the full and the small configuration, ``MUTANTS_JOBS``
at a time beside the builds and simulations, as ``dv/mutants/equivalent.rst``
describes, and writes its logs to ``build/mutants/proofs``. The same run
checks the caught row m016 that way and stops unless the check finds that it
differs. The proof of m038 cuts out the six ``rpe_md_merge`` instances of
``rpe_md_assemble`` and so does not read their merge trees.

The run ends with a table of the rows (test, result and seconds) and the
line ``N caught, N proved, N waived, N survived``. A row is caught when its
test reports a failure, an assertion fails or the cycle watchdog fires, and
proved when its equivalence is proved at every parameter set of both
configurations. A surviving row listed in ``dv/mutants/waivers.txt`` (at
most two, each with its reason) is waived. Every other row counts as
survived, including a simulation past its wall-clock limit, a run that
leaves no log, a log whose result cannot be read, and a proof that finds a
difference, fails, runs past its CPU time limit or gets no verdict, and
``make mutants`` fails unless that count is zero. Both limits are
``MUTANTS_TIMEOUT`` (1,800 s).
``.ci/run`` fails when the line is missing.

In the clean-clone run of release 1.3 the table held 165 rows, of which
154 were caught, 9 proved, 2 waived and 0 survived. The 28 rows drawn in
the lines that the second pass added or changed (m243 to m270) were all
caught: 20 by unit testbenches, 7 by top-level tests and m262 by the
bank-select range assertion of ``rpe_delay_line_checker`` in
``small_csum_placement``. Older rows follow their lines, and m177 left
with its line (``dv/mutants/equivalent.rst``).

In the clean-clone runs of release 1.4 the table held 185 rows, of which
173 were caught, 10 proved, 2 waived and 0 survived. Of the 20 rows drawn
in the lines that the validators added or changed (m271 to m290), each
with its unit testbench, 18 were caught in the first run. m280, which
fills the lane part of a start without one, survived ``unit_csum_check``
because its testbench, like the block, always gave a start its part. The
testbench gained a phase of such starts with assertions off and a reset
after it, which catches the row. m289 is the default of a structure whose
every field the same block writes, and it is proved.

The refusal of an IP validator without its own checksum kind added four
rows (m291 to m294), on the lines of ``ipv4_unopened``, ``ipv6_unopened``,
``validator_unopened`` and ``descriptor_bad`` in ``rpe_table_ctrl``, drawn
with ``--added-since 9e8f747 --units rpe_table_ctrl.sv --grep
'unopened|descriptor_bad'``. All four were caught by ``unit_cfg`` in a run
of ``dv/mutants/run_mutants.sh m291 m292 m293 m294``, m291 and m294 by the
testbench and m292 and m293 by ``a_descriptor_limits`` of
``rpe_cfg_checker``. With that assertion removed from a copy, the
testbench alone catches all four.

The figures below were taken on the shared machine at a load average of
about 9, with ``/usr/bin/time``, on the rows named on the command line of
``dv/mutants/run_mutants.sh`` (``MUTANTS_JOBS=2``,
``MUTANTS_VERILATOR_JOBS=2``). The 138 rows with a unit test were all
caught again except m232, which survived and is waived as before, and the
138 rows ran in 196 s. The proof rows were run on their own with
``MUTANTS_JOBS=1``, and all 9 were proved while m016 came out as differing.
Rows run once with and once without ``+stop_on_failure`` on the same binary
of the copy give the first four lines of the table.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - run
     - CPU time in full
     - CPU time now
   * - md_assemble rows m023, m045, m170
     - 64 to 70 s each
     - 0.2 to 1.7 s each
   * - md_assemble row m249
     - 71 s
     - 37 s
   * - parse_stage rows m001, m030, m140, m247
     - 12 to 15 s each
     - 11 to 14 s each
   * - proof of m038 at the full configuration
     - 1,086 s
     - 35 s
   * - every proof and the m016 check
     -
     - 701 s

The parse_stage rows gain little because most of their run is spent
reading the vectors. The copy's builds and its runs with no row took 1,127 s
of wall-clock time beside the product's build of ``md_assemble``, and the
whole run of the 138 rows took 3,197 s of CPU time. Every testbench that the
copy builds holds at least one switched row, so none of them can reuse the
product's binary.

The waived rows m232 and m242 could be proved only over the units that
feed them. A proof of m242 over ``rpe_cfg`` and ``rpe_match_bank``, joined
as ``rpe_top`` joins them, was tried outside ``make mutants`` and stopped
when Yosys, building the miter (341,601 flip-flops once the tables were
mapped to registers), reached 21 GB of memory. No proof over the units
around ``rpe_toeplitz`` was tried, because its inputs come from the whole
lane.

The 19 rows of m295 to m315 that name a test were run with
``dv/mutants/run_mutants.sh`` (``MUTANTS_JOBS=3``,
``MUTANTS_VERILATOR_JOBS=2``) under ``/usr/bin/time`` on the shared machine,
at a load average of 7 to 17. The first run, which also ran the four-segment
unit testbenches on the product because their logs were missing, took 779
s of CPU time and 267 s of wall-clock time. The last run, with the
product's logs present and the compiler cache warm, took 219 s of CPU time
and 93 s of wall-clock time, of which the proofs of m298 at both
configurations and the m016 check took 71 s. Each row ran in under 2 s.
The copy's first build and run with no row of each testbench took the CPU
times below, so the rows add about 280 s of CPU time to a mutant stage
with a cold cache. ``unit_stats_800g`` and ``unit_csum_check_small_800g``
also add 42 and 35 s of CPU time to the test stage. The whole table of
210 rows then ran in the clean-clone runs of tree 8a47ab0 (Release 1.5
runs): 195 caught, 13 proved at all four configurations, 2 waived and 0
survived.

No row of the table names an ``x4s_`` test. That path was run with
``MUTANTS_TABLE`` set to a table holding m307 alone, named
``x4s_five_tuple``. The copy's small 800GbE testbench took 406 s of CPU
time to build, against 33 s for ``unit_csum_check_small_800g``, and
``a_write_enable_copy`` of ``rpe_delay_line_checker`` caught the row.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - testbench in the copy
     - rows
     - CPU s
   * - ``unit_ingress_800g``
     - 3
     - 74
   * - ``unit_deep_capture_800g``
     - 8
     - 61
   * - ``unit_csum_check_800g``
     - 3
     - 37
   * - ``unit_egress_800g``
     - 2
     - 37
   * - ``unit_stats_800g``
     - 1
     - 36
   * - ``unit_csum_check_small_800g``
     - 1
     - 33

Run time
--------

``.ci/run`` must finish within 60 minutes on 8 cores and within 100 minutes
on 2 cores (``taskset -c 0,1``), measured at each release, so the whole run
must stay well under 200 minutes of CPU time. Release 1.0 took 59 min 53 s and 322 minutes of CPU
time on a clean clone on 8 cores. Every figure below was taken on the shared
build machine at a load average of 11 to 35, so CPU time (user plus system)
is the figure to compare. Wall-clock times on that machine are given only
where they are stated as such.

Release 1.3 runs
~~~~~~~~~~~~~~~~

The present schedule and the shorter steps were measured on a clean clone
with an empty ``HOME``, ``CI=true`` and the machine's environment, as
``bash .ci/run``. On two cores the run was pinned with ``taskset -c 0,1``
while every other process of the machine was confined to its other cores,
and nothing else ran during the run. The per-step figures come from the
``cpu by step`` list that ``.ci/run`` prints.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - step
     - 2 cores
     - 6 cores
   * - whole run, wall-clock
     - 89 min 27 s (5,367 s)
     - 32 min 13 s (1,933 s)
   * - CPU time of the run
     - 177.8 min
     - 187.8 min
   * - lint, elab, tests and seed 2 (one make)
     - 3,781 s, 7,515 CPU s
     - 1,362 s, 7,933 CPU s
   * - mutant stage
     - 1,581 s, 3,147 CPU s
     - 565 s, 3,325 CPU s
   * - result
     - 82 passed, 0 failed; seed 2 26 passed; 154 caught, 9 proved,
       2 waived, 0 survived
     - the same

On two cores the largest steps were the full-size testbench build (1,929
CPU s), the two small-configuration builds of the product and of the
mutant copy (405 and 434 s), ``digest`` (404 s), the product's and the
copy's ``unit_md_assemble`` (310 and 291 s) and ``unit_cfg`` (180 and 230
s). The test make kept both cores busy for 99 percent of its wall-clock
time. The last run of the tree before these changes, on 8 cores, took 63
min 2 s.

Release 1.4 runs
~~~~~~~~~~~~~~~~

Release 1.4 was measured the same way, on a build machine with eight cores
whose cores are faster than those of the release 1.3 runs, so the two
releases' times are not comparable. The full-size testbench build took 926
CPU s here against 1,929 s there. During the first 22 minutes of the 2-core run a
coverage run used the other six cores, and nothing else ran beside the
8-core run.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - step
     - 2 cores
     - 8 cores
   * - whole run, wall-clock
     - 46 min 40 s (2,800 s)
     - 12 min 48 s (768 s)
   * - CPU time of the run
     - 92.9 min
     - 98.6 min
   * - lint, elab, tests and seed 2 (one make)
     - 1,901 s, 3,788 CPU s
     - 530 s, 4,099 CPU s
   * - mutant stage
     - 895 s, 1,784 CPU s
     - 234 s, 1,812 CPU s
   * - result
     - the same as on 8 cores
     - 90 passed, 0 failed; seed 2 28 passed; 173 caught, 10 proved,
       2 waived, 0 survived

On eight cores the largest steps were the full-size testbench build (926
CPU s), the small-configuration builds of the mutant copy and of the
product (234 and 217 s), the product's and the copy's ``unit_md_assemble``
(206 and 172 s), ``unit_cfg`` (159 and 131 s) and ``digest`` (147 s).

Release 1.5 runs
~~~~~~~~~~~~~~~~

Release 1.5 (tree 8a47ab0) was measured on the same eight-core machine,
first on 8 cores with nothing else running and then pinned to cores 0 and
1 with ``taskset -c 0,1``, with only two short proofs and document edits on
the other cores.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - step
     - 2 cores
     - 8 cores
   * - whole run, wall-clock
     - 77 min 4 s (4,624 s)
     - 20 min 39 s (1,239 s)
   * - CPU time of the run
     - 152.8 min
     - 146.5 min
   * - lint, elab, tests and seed 2 (one make)
     - 2,949 s, 5,839 CPU s
     - 803 s, 5,564 CPU s
   * - mutant stage
     - 1,672 s, 3,324 CPU s
     - 430 s, 3,222 CPU s
   * - result
     - the same as on 8 cores
     - 117 passed, 0 failed; seed 2 46 passed; 195 caught, 13 proved,
       2 waived, 0 survived

On eight cores the proofs set the length of the mutant stage (429 s, eight
at a time beside the copy's builds), while the copy's builds and runs took
317 s and the rows 42 s. The rows with the longest proofs were m237, m027
and m012, with 767, 541 and 496 s of wall-clock time summed over their four
configurations. The largest steps
of the run were the full-size testbench build (961 CPU s), the small
800GbE build (375 s) and the small builds of the copy and of the product
(257 and 216 s).

Top-level testbench build
~~~~~~~~~~~~~~~~~~~~~~~~~

Verilator writes about 270 MB of C++ for ``tb_top`` in 231 files: 156 MB of
evaluation code and 115 MB of construction and settle code, which Verilator
calls slow code and which runs once per test. It concatenates the files
into one group of each kind per build job. Verilator itself took 195 s of
CPU time on this tree (read from the process table), and almost all of the
rest of the build is the C++ compile of the groups. ``dv/tb/run_top.sh``
compiles the slow groups without optimization (``OPT_SLOW=-O0``) and keeps
``-O1`` for the evaluation code and the Verilator runtime (``OPT_FAST`` and
``OPT_GLOBAL``). ``-CFLAGS -O1`` is no longer given, because it came after
these variables on every compiler line and overrode them.

The table gives the CPU seconds (user plus system) of each compiler run of
one build at four jobs. The figures marked (a) were read from the process
table every 15 s while ``make test`` built the same tree, so they can be low
by up to 15 s. The others are compiler runs of the same generated files,
each timed with ``/usr/bin/time`` and the compiler line of
``verilated.mk``. The runs marked (b) went on while the machine was short
of memory and spent about 90 s each in the kernel.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - compiler run
     - C++
     - ``-O1``
     - ``-O0``
   * - slow group 0
     - 29.1 MB
     - 280 (a)
     - 60
   * - slow group 1
     - 28.5 MB
     - 346 (a)
     - 126
   * - slow group 2
     - 29.0 MB
     - 313 (b)
     - 129
   * - slow group 3
     - 27.8 MB
     - 250 (b)
     - 57
   * - four slow files alone (``root`` 0 and 1, ``rpe_lane`` 19 and 27)
     - 12.1 MB
     - 78
     - 34
   * - evaluation group 0
     - 38.9 MB
     - 367 (a)
     - not built
   * - precompiled header, each of two
     - 97 MB
     - 7
     - 7

The three other evaluation groups (38.3 to 39.6 MB) were not timed as
groups, because those runs were stopped. Their 79 files, compiled one by
one at ``-O1``, took about 1,020 s together. Taking each group at the
367 s of group 0, and the runs marked (b) at their user time (222 s and
154 s), a build at four jobs spends about 2,680 s of CPU time with the
slow groups at ``-O1`` and about 2,050 s with them at ``-O0``,
Verilator's own 195 s included. The same saving applies to every top-level
build that ``make mutants`` makes in a copy of the tree.

Only the construction, static, settle and final steps and the trigger
dumps of ``VL_DEBUG`` are slow code. Every timed process and every function
that the evaluation loop calls lives in the evaluation files, and the one
slow function that each evaluation step calls is a trigger dump whose body
is compiled out without ``VL_DEBUG``.

The longest tests ran as below on two binaries linked from the same
evaluation objects (``-O1``) with either kind of slow group, each run with
the arguments of ``make test`` on seed 1 and all eight runs side by side.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - test
     - slow ``-O1``, CPU s
     - slow ``-O0``, CPU s
     - result
   * - ``linerate``
     - 142
     - 140
     - pass
   * - ``throughput``
     - 82
     - 81
     - pass
   * - ``random``
     - 88
     - 87
     - pass
   * - ``csum_jumbo``
     - 63
     - 64
     - pass

The two kinds differ by less than 2 % on every test.

Each compile of one file carries about 1 s of fixed cost, most of it in
loading the 97 MB precompiled header. The 84 largest slow files compiled
one by one at ``-O0`` took 366 s together, where the four groups that hold
them and 35 more files took 372 s. The top-level build therefore keeps
Verilator's grouping (``--output-groups`` at its default, one group per
job) and its default split. No build with ``--output-split`` or
``--output-split-cfuncs`` below the default of 20,000 statements was
measured, and no build with ``OPT_FAST`` other than ``-O1``. The largest
single files are two slow ``rpe_lane`` files of 8.5 MB, each 48 s at
``-O0``.

Job counts
~~~~~~~~~~

The top-level build gates every top-level test, so ``.ci/run`` gives it
every core (``TOP_VERILATOR_JOBS``, one group per job) and runs lint, elab
and the unit testbenches beside it under ``nice -n 10``
(``SIDE_PRIORITY``). Seed 2 runs in the same make, so its testbenches are
those of the test stage with the same job counts, because Verilator
rebuilds a testbench whose command line has changed. The effect
of these two changes on wall-clock time has not been measured. At four
jobs one compiler run of a 39 MB evaluation group at ``-O1`` took up to
3.2 GB, and one of a 29 MB slow group at ``-O0`` up to 2.1 GB. Eight jobs
halve the groups, and the memory of eight such runs at once has not been
measured either.

Schedule
~~~~~~~~

``make test`` hands its goals to one make in this order:

#. the top-level testbench build, the stimulus of seed 1 and the
   small-configuration build and stimulus;
#. the stimulus of each seed in ``TEST_SEEDS``, for both builds;
#. the unit testbenches, the longest builds first (``UNITS_FIRST``), then
   their runs on those seeds;
#. the small-configuration tests and the Python and header checks;
#. the longest top-level tests (``TOP_TESTS_FIRST``), then the top-level
   runs of the seeds, the longest first (``REGRESS_TOP_FIRST``), then the
   runs of the seeds on the small 800GbE testbench, again the longest first
   (``REGRESS_X4S_FIRST``), then the other top-level tests.

Make starts the goals in list order, one for each free job slot, and
waits for a slot at the next goal in the list. A goal whose prerequisites
are still running is passed over, and make takes it up again only in its
next pass over the list, after it has started every goal behind it. The
unit testbenches therefore hold the slots while the top-level testbench
builds, and the slots that free up after that build go to the longest
top-level tests, so the run ends on short ones. With the longest top-level
tests at the head of the list, make passed over them during the build and
started them after every short test. For the same reason ``make test``
creates ``build/results`` before its make starts. Otherwise the stimulus
waits for that directory as a job of its own and is started only in the
next pass, after the unit testbenches. ``make test`` stops with an error
when the order leaves out a test.

The mutant stage starts after the test make has ended, and not beside it
at a lower priority, because the copy's builds, its runs and its proofs
have wall-clock limits (``MUTANTS_BUILD_TIMEOUT`` and ``MUTANTS_TIMEOUT``).
Beside two top-level tests at normal priority, a job at ``nice -n 10``
gets about a tenth of a core, so the copy's build of ``unit_md_assemble``
(about 840 s of CPU time) or the proof of m038 could reach its limit and
fail a run that would pass alone.

Every step of ``make test`` and of the seed runs appends a line to
``build/cpu.txt`` with its name and its user, system and wall-clock
seconds, and the tests of the mutant copy do the same in the copy's
``build/cpu.txt``. ``.ci/run`` prints a ``cpu:`` line for the test make
and one for the mutant stage, and after the mutant stage the 40 largest
steps of both files. Lint and elab have no line of their own. Their share
is the test make's CPU time less the sum of its steps, and the Yosys log
of each elab job gives its own time.

The stopped 2-core run above left its logs, and their times show where
the stages ran short of work. Times are from the start of the run. For
about 25 minutes of its test stage another job shared the two cores.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - phase
     - minutes from start
     - one core idle
   * - stimulus of seed 1 done
     - 21
     - none
   * - top-level testbench build done
     - 44
     - none
   * - unit testbenches done, first top-level test done
     - 62 to 64
     - none
   * - ``TOP_TESTS_FIRST`` run
     - 85 to 108
     - none
   * - test stage done
     - 108
     - 34 s, ``pass_bounds`` alone
   * - seed 2 stimulus, beside the seed 2 unit runs
     - 108 to 109
     - none
   * - seed 2 done
     - 119
     - 111 s, ``random_pass`` alone
   * - mutant copy's builds and runs with no row, beside the proofs
     - 119 to 186
     - up to 1 min at the end
   * - run stopped, 52 of 156 rows run
     - 191
     - not measured

The old order held the ``TOP_TESTS_FIRST`` tests back until 85 minutes
in. They still filled both slots to the end, so that run lost only the
stage ends, about 3.5 minutes of one core before the rows. With
``parity`` (about 500 s) started last, the test stage alone could leave
one core idle for up to 8 minutes. In the joined schedule seed 2 has no
end of its own, and the ends left are those of the test make and of the
mutant stage. No 2-core run of it has been taken.

Other steps
~~~~~~~~~~~

Each step below was timed with ``/usr/bin/time``, with the command that
``make test`` runs for it. The unit testbench was built without the cache
at two jobs.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - step
     - CPU s
     - wall-clock
   * - ``gen_tests`` (stimulus of every top-level test)
     - 78
     - 1 min 30 s
   * - ``dissect_check`` (tshark)
     - 10
     - 13 s
   * - ``model_selftest``
     - 2.5
     - 5 s
   * - ``unit_cfg`` build, files split as in ``make test``
     - 238
     - 6 min 26 s
   * - ``unit_cfg`` build, Verilator's default grouping
     - 214 user
     - 24 min 37 s
   * - ``unit_cfg`` run
     - 0.3
     - 0.4 s

Unit testbenches turn grouping off and split files at 4,000 statements, so
that a planted fault recompiles only the files that hold its module.
Built with Verilator's default grouping instead (two groups of each kind),
``unit_cfg`` took 214 s of user time where the split build took 224 s. That
build ran while the machine was short of memory, and its 231 s of system
time are left out. The split stays, because it costs little here and serves
the planted faults. No other unit testbench was timed.

In the ``make test`` run of the same tree, the ``make elab`` jobs
``md_merge_part`` and ``md_merge_region`` took 166 s and 132 s of CPU time
(from their Yosys logs), and ``md_assemble`` 2 s. The ``top`` job of that
run did not finish, so its time was not measured. Lint was not timed.

The seed 2 step was last timed before checksum validation was added, at
195 to 238 s of CPU time for ``make regress SEEDS=2`` on testbenches that
``make test`` had built. It has not been timed on the present tree, and
neither has the hit rate of the compiler cache.

Loop unrolling and elab jobs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Verilator unrolls every procedural loop of up to 64 passes
(``--unroll-count``) and inlines a testbench function at every call. The
testbench of ``rpe_lane_tail`` (``unit_md_assemble``) calls its model
functions from 63 places, so 160 MB of its 230 MB of C++ was the
testbench's initial process, and Verilator held 2.9 GB. The merge trees of
``rpe_md_merge`` were a small part of it. With ``rpe_md_merge`` kept as one
class per parameter set (``no_inline``) the C++ came to 210 MB, so that was
not kept. The units in ``UNITS_UNROLL`` are built with ``--unroll-count 8``
and, with their code that much smaller, with their evaluation code at
``-O1`` again instead of ``-O0``. The loops that are no longer unrolled run
as loops, with the same results.

Each figure below is the CPU time (user plus system) of ``make
build/results/unit_<unit>.log`` at two jobs without the compiler cache,
timed with ``/usr/bin/time -v`` on the shared machine at ``nice -n 5``. The
run is the testbench binary alone on seed 1. The ``unit_parse_stage``
figures include the run of its vector model.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - unit testbench
     - before, CPU s
     - after, CPU s
     - run before, s
     - run after, s
   * - ``unit_md_assemble``
     - 810
     - 299
     - 61
     - 9 to 10
   * - ``unit_parse_stage``
     - 158
     - 109
     - 15.5
     - 10.5
   * - ``unit_csum_window``
     - 121
     - 89
     - 1.8
     - 2.3

For ``unit_md_assemble`` the C++ fell from 230.5 MB in 253 files to
53.0 MB in 161 files, Verilator's own time from 110 s to 18 s and its
memory from 2,970 MB to 840 MB. For ``unit_parse_stage`` it fell from 16.8
to 12.0 MB, and for ``unit_csum_window`` from 20.3 to 13.3 MB, where the
run takes 0.5 s longer. ``unit_csum_window`` was already at ``-O1``.
``unit_pass_handover`` took 140 s and 130 s, with its run at 0.6 s and
0.9 s, and keeps the default, because the difference is within the spread
of the loaded machine. Verilator alone, without the compiler, wrote 17.1
and 17.3 MB for ``unit_cfg`` at the two unroll counts, and it keeps the
default too. No top-level build was tried with a lower unroll count,
because the top-level tests take more than twice the CPU time of its build.

``make elab`` took 579 CPU s with the seven jobs above, of which the
``top`` job took 241 s (3.2 GB), the two parse stage jobs 57 s each and
``tlv`` 7 s. The ``top`` job as it was before, with only
``rpe_md_assemble`` cut out, took 514 s and 6.9 GB on the same machine,
321 s of it in ``check``, so the cut saves about 150 s of CPU time and
3.7 GB. The merge tree jobs were not changed (``md_merge_part`` 124 s and
``md_merge_region`` 89 s in this run). Lint was not changed.

Clean-clone runs
~~~~~~~~~~~~~~~~

The clean-clone figures are taken with the commands below, the second
pinned to two cores. The CPU time is that of the run and its children.

Release 1.3 was run once this way on 8 cores, with the machine otherwise
idle (no layout, no other build). It took 31 min 21 s of wall-clock time
and 156.9 CPU minutes: 1,292 s for lint, elab and the 80 tests, 67 s for
seed 2 (23 runs) and 517 s for the mutant stage (126 caught, 9 proved,
2 waived, 0 survived). It ended with ``random_pass`` failing on a fault of
its stimulus, a held gap after a start beat that another packet shared,
and the corrected stimulus passed on the testbench that run had built.
The free memory, sampled every 5 s, fell to 61 MB while the four elab
jobs, the top-level testbench build and the unit builds ran together. Two
2-core runs of release 1.3 (``taskset -c 0,1``) were started beside other
builds on cores 2 to 7, and both lost their top-level testbench build to
the kernel's memory limit within 15 minutes, so no 2-core figure of release
1.3 exists. The 156.9 CPU minutes of this 8-core run mean that two busy
cores need at least 79 minutes of the 100-minute target. The second-pass
lane doubles the compiled copies of ``rpe_parse_stage`` in the top-level
build, because Verilator makes one per parameter set (``STAGE`` and
``PASS``), and this is the largest lever left. Since then
``dv/tb/run_top.sh`` runs Verilator and the compiler as two steps, because
Verilator held its 3.7 GB while its compiler jobs ran.

A clean-clone run of tree 666fb31 (release 1.3 with the four cover points
of ``rpe_pass_handover_checker``), alone on the 8-core machine with an empty
HOME, passed in 50 min 28 s and 209.4 CPU minutes (12,012 s user and 555 s
system): 1,176 s for lint, elab and the 82 tests, 78 s for seed 2 (26 of
26) and 1,769 s for the mutant stage (154 caught, 9 proved, 2 waived,
0 survived).

The clean-clone run of the final release 1.3 tree (82 tests and 165 mutant
rows) passed on 8 cores in 52 min 09 s and 215.4 CPU minutes (12,405 s
user and 517 s system): 1,200 s for lint, elab and the tests, 93 s for
seed 2 (26 of 26) and 1,832 s for the mutant stage (154 caught, 9 proved,
2 waived, 0 survived). A ``make macro-test`` build ran beside it at
``nice -n 10`` on three jobs for its last 20 minutes. The largest process
held 6.9 GB, the free memory did not fall below 3.0 GB, and the compiler
cache served 5.8 % of the compiler runs. In the mutant stage the switched
copy's top-level build spent most of its time in one compiler job on one
large group of classes, which the earlier runs did not show.

A clean-clone run of the tree with the lane delay chains, the top-level
build of ``dv/tb/tb_build.vlt`` and no full-size build in the mutant copy
was pinned to cores 0 and 1 with ``taskset -c 0,1``, with every other
process of the machine confined to cores 2 to 7. For about 25 of its
minutes another job (a proof and a top-level build) also ran on cores 0
and 1 before it was moved. The top-level testbench build ended after about
46 minutes, and after 85 minutes the run had written 61 of its 82 test
logs and used about 146 CPU minutes. Make had started the top-level tests
of ``TOP_TESTS_FIRST`` last, not first, because the goals that waited for
the top-level build were passed over while the unit testbenches took the
two job slots. The longest top-level tests (``parity`` alone takes about
500 s of CPU time), seed 2 and the mutant stage were still to run. A
complete mutant stage with proofs took 5,495 CPU seconds in a separate run
with the same mutant tests, on the tree before the lane delay change, so the 2-core run would have needed well over 120
minutes, and it was stopped unfinished. That tree missed the 2-core
target, which release 1.3 met (Release 1.3 runs, above).

.. code-block:: sh

   git clone <repository> /tmp/ci_meas8
   cd /tmp/ci_meas8
   env HOME=/tmp/ci_home8 CI=true /usr/bin/time -v bash .ci/run
   env HOME=/tmp/ci_home2 CI=true /usr/bin/time -v taskset -c 0,1 bash .ci/run

The 8-core run below was taken on the tree with 107 mutant rows, before
two changes to the mutant stage: the row in ``rpe_match_bank`` that named
``digest`` now names ``exceptions``, and the top-level build in the mutant
copy now gets one compiler job per core. In that run the copy's top-level
build at four jobs took about 21 minutes, its run of ``digest`` with no row
selected about 13 minutes and the ``digest`` row about 11 minutes, the
rows in all 780 s. The run shared the machine with a coverage build and
its tests for its first 23 minutes, with a layout run at ``nice -n 15`` on
four threads throughout, and with the 2-core run below for its last 50
minutes. No 8-core run has been taken since those two changes, and no run
on a quiet machine.

The 2-core run was pinned with ``taskset -c 0,1`` and started 31 minutes
after the 8-core run, on the same tree with the two RAM wrapper rows added.
It was stopped after 65 minutes, still in its test stage, with 29 of the
57 tests passed and none failed, so its figures are lower bounds.

.. list-table::
   :header-rows: 1
   :widths: 14 14 14 16 14 14 14

   * - cores
     - wall-clock
     - CPU time
     - lint, elab and tests
     - seed 2
     - mutants
     - tests
   * - 8
     - 77 min 23 s
     - 267 min
     - 1,672 s
     - 136 s
     - 2,827 s, 107 caught
     - 57
   * - 2
     - over 65 min, stopped
     - not measured
     - over 65 min, not finished
     - not run
     - not run
     - 29 of 57 passed, none failed

Both runs miss their targets of 45 and 100 minutes. The CPU time of the
8-core run alone, 267 minutes, is more than two cores can give in 100
minutes. The compiler cache served 4.6 % of the compiler runs of the
8-core run, because a clean clone starts with an empty cache and the mutant
copy differs from the product in every module that holds a row.

The clean-clone run that landed release 1.1 (the tree of the 8-core run
above with the two changes to the mutant stage) passed in 2,322 s on 8
cores on an otherwise idle machine, which meets the 8-core target. Its CPU
time was not recorded.

A second 2-core run, of the release 1.1 tree with the six top-level rows on
``small_five_tuple``, the unit testbenches at ``-O1`` and the shortened
``digest`` test, but before the ``-O0`` units and the test order below, ran
pinned with ``taskset -c 0,1`` on a machine that other builds kept busy.
Lint, elab and its 58 tests took 4,824 s, all passing, seed 2 took 293 s
with 19 of 19 passing, so those two stages alone took 85 minutes. The run
ended without a summary early in its mutant stage, whose builds and 109
rows cannot fit in the 15 minutes left, so it misses the 2-core target.

A clean-clone run of release 1.2 (with every change above and the
steering hash tests and rows) on 8 cores, on a machine with nothing else
running, passed in 27 min 00 s and 191.6 CPU minutes (10,977 s user and
519 s system): 1,009 s for lint, elab and the 65 tests, 179 s for seed 2
(20 of 20) and 423 s for the mutant stage (127 of 127 caught). The compiler
cache served 6.0 % of the compiler runs, and the largest process held
4.8 GB. That meets the 8-core target. On two cores the same CPU time needs
at least 96 minutes with both cores busy throughout, so the 2-core target
has no margin, and no 2-core run of release 1.2 was taken.

With the 138-row table, whose nine equivalent rows are proved in the
mutant stage, and the match-table commands past the last stage added to
``digest``, a clean-clone run on 8 cores passed in 39 min 19 s and 218.9
CPU minutes (12,584 s user and 547 s system): 1,100 s for lint, elab and
the 65 tests, 122 s for seed 2 (20 of 20) and 1,130 s for the mutant stage
(127 caught, 9 proved, 2 waived). A coverage run beside it ended during
its first 15 minutes. In the mutant stage the copy's builds and runs took
598 s and the proofs 1,127 s, nearly all of it the proof of m038 at the
full configuration (1,819 s for both configurations together), whose two
reads of ``rpe_md_assemble`` shared the machine with the copy's builds.
That meets the 8-core target with about 6 minutes to spare. The 2-core
target would need at least 110 minutes with both cores busy throughout.

Step figures
~~~~~~~~~~~~

The figures below were taken one step at a time on the tree with 109
mutant rows, the six top-level rows on ``small_five_tuple``, the unit
testbenches at ``-O1`` (construction code at ``-O0``, and every unit of
``UNITS_O0`` wholly at ``-O0``), the ``digest`` test ending on
``tcp_options`` and the parse stage rows on shared vectors. Each step ran
alone at ``nice -n 5``, pinned to two cores with ``taskset``, and without
the compiler cache, while other builds kept the machine at a load average
of 12 to 19. Wall-clock times are therefore long, and the CPU time (user
plus system) is the figure to compare. The elab figure is the sum of the
Yosys logs of the stopped 2-core run above, whose elab input is unchanged.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - step
     - CPU s
     - wall-clock
   * - top-level testbench build, full size, two compiler jobs
     - 2,445
     - 44 min 41 s
   * - top-level testbench build, small configuration, two compiler jobs
     - 374
     - 3 min 47 s
   * - ``make lint``
     - 242
     - 10 min 19 s
   * - ``make elab``, four jobs
     - 841
     - not comparable
   * - ``gen_tests``, every stimulus of seed 1
     - 70
     - 1 min 22 s
   * - ``model_selftest`` and ``dissect_check``
     - 8
     - 13 s
   * - parse stage model, one run of ``stage_model.py``
     - 23
     - 38 s
   * - the 40 top-level tests, seed 1, one after another
     - 2,167
     - not comparable

Each unit testbench was built and run once through ``make
build/results/unit_<unit>.log`` at Verilator's default ``-Os`` and again
with ``VERILATOR_OPT`` as it now stands (``OPT_FAST=-O1``,
``OPT_SLOW=-O0``, ``OPT_GLOBAL=-O1``).

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - unit testbench, build and run
     - ``-Os``, CPU s
     - ``-O1``, CPU s
     - change
   * - ``unit_cfg``
     - 233
     - 203
     - -30
   * - ``unit_csum_check``
     - 60
     - 58
     - -2
   * - ``unit_csum_window``
     - 116
     - 113
     - -3
   * - ``unit_digest``
     - 81
     - 79
     - -3
   * - ``unit_egress``
     - 50
     - 45
     - -5
   * - ``unit_ingress``
     - 100
     - 92
     - -8
   * - ``unit_md_assemble``
     - 1,225
     - 903
     - -322
   * - ``unit_parse_stage``
     - 259
     - 174
     - -85
   * - ``unit_root_lookup``
     - 34
     - 36
     - +2
   * - ``unit_stats``
     - 69
     - 63
     - -6
   * - ``unit_tlv``
     - 153
     - 151
     - -2
   * - ``unit_xmatch``
     - 87
     - 81
     - -6
   * - all twelve
     - 2,467
     - 1,997
     - -471

The same builds with the evaluation code at ``-O0`` as well took 1,417 s
for all twelve, and the simulations alone ran 1 to 14 times as long as at
``-O1`` (``unit_csum_check`` 1.6 s and 19.3 s, ``unit_md_assemble`` 2.6 s
and 17.6 s, ``unit_parse_stage`` 5.5 s both ways). A unit's simulation runs
on seeds 1 and 2, in the copy with no row and once per mutant row, while
its build is made twice (test stage and copy). Weighed that way, ``-O0``
saves time for ``unit_md_assemble`` (581 s against 903 s),
``unit_parse_stage`` (83 s against 174 s) and ``unit_tlv`` (68 s against
151 s), which were then the units of ``UNITS_O0``. ``unit_cfg`` builds in 125 s
instead of 203 s at ``-O0``, but its rows m100 and m101 then took 159 s
and 158 s each in a ``make mutants`` run (four rows at a time on six
cores, wall-clock), against 36 s and 37 s at ``-Os`` in the 8-core run,
so it stays at ``-O1``. In that run, on the tree with ``unit_cfg`` at
``-O0`` as well, all 109 rows were caught, and the twelve
``unit_md_assemble`` rows took 20 to 30 s each.

The top-level tests that took 60 s of CPU time or more on seed 1 were
``parity`` (311 s), ``digest`` (214 s), ``epochs`` (196 s),
``parity_capture`` (164 s), ``linerate`` (129 s), ``exception_lanes``
(125 s), ``overflow`` (88 s), ``throughput`` (75 s), ``parity_tlv_stop``
(71 s), ``features`` (63 s) and ``stats`` (63 s). The ``digest`` test took
282 s with its graph list ending on ``geneve`` and 214 s ending on
``tcp_options``, on the same build. The small configuration's
``five_tuple`` takes about 1 s.

In a run of ``make mutants`` on the parse stage rows m001, m004 and m017,
each row took 7 to 8 s of wall-clock time on the shared vectors, against
44 to 51 s per parse stage row in the 8-core run above. The six rows on
``small_five_tuple`` were each caught within 1 s in a run of ``make
mutants`` on those rows alone, in which the product's and the copy's small
testbenches were built.

From these figures, the changes take about 2,200 s of CPU time out of the
mutant stage for the six top-level rows (the copy's full-size build of
2,445 s, its runs of ``random``, ``five_tuple``, ``exceptions``,
``epochs`` and ``stats`` with no row, 329 s, and the rows on full size,
less two small builds of 374 s each), about 940 s for the unit builds of
the test stage and of the copy at ``-O1``, about 650 s more for the units
of ``UNITS_O0``, 460 s for the parse stage rows and 68 s for ``digest``.
This is an estimate from single steps, not a measured run. The sum of the
steps above, with the seed 2 runs (about 570 s) and the mutant rows (about
660 s) added, comes to about 185 minutes of CPU time for a clean-clone run,
against the aim of 150. The largest parts are the full-size top-level build
(2,445 s), the top-level tests (2,167 s), the unit builds of the test stage
and of the copy (about 1,500 s each) and elab (841 s).

Top-level test length
~~~~~~~~~~~~~~~~~~~~~

One cycle of the full-size testbench costs about 3 ms of CPU time. In a
``perf record`` profile of ``parity`` and ``pass_throughput``, 92 to 93
percent of the samples fell in the evaluation of the RTL modules and about
5 percent in the inlined top level, the bound checkers and the sampled
values of their assertions. The driver, monitor, scoreboard and coverage
code took under 0.6 percent, and so did the timing scheduler of
``--timing``. The testbench was therefore left as it was, and a test's CPU
time follows its cycle count.

Most of those cycles went to register writes. A write takes about four
cycles with the random handshakes, a graph load took 1,300 to 3,800
writes, and the stimulus files of seed 1 held 176,000 writes in all. Three
changes to the stimulus brought that down to 48,000, and every packet,
expectation and check stayed as it was:

* The loader writes the entries of a load in the order of their images,
  so that equal images follow one another without staging writes between
  them. This takes about two thirds of the writes out of every load in the
  full configuration.
* ``parity``, ``parity_capture``, ``exception_lanes`` and the parity cases
  of ``pass_parity`` load graphs into an epoch that already holds them,
  and now skip the entries that hold the wanted image.
* ``overflow`` ran the whole ``random`` stimulus before its trials, which
  repeated the ``random`` test exactly. Its own file now holds the first
  500 of those packets, and its trials dropped and cut the same packets as
  before (29 and 3 on seed 1, 30 and 2 on seed 2).

The table gives the tests that had taken about 100 s or more. Every
figure was taken on one prebuilt testbench of this tree with
``/usr/bin/time``, before on the old stimulus and after with all three
changes, at a load average of 6 to 9. CPU time on that machine varies with the load (one run
of ``overflow`` on the old stimulus took 149 s and another 100 s), so the
simulated time at ``$finish`` (384 cycles to the microsecond) is the
figure to compare. The runs without a simulated time were made with
``+verilator+quiet``, which leaves it out.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - test
     - before, CPU s
     - before, simulated us
     - after, CPU s
     - after, simulated us
   * - ``digest``
     - 460
     - not taken
     - 349
     - 265
   * - ``parity``
     - 423
     - not taken
     - 28
     - 18
   * - ``pass_parity``
     - 291
     - 186
     - 54
     - 41
   * - ``epochs``
     - 235
     - 191
     - 95
     - 73
   * - ``exception_lanes``
     - 225
     - 145
     - 46
     - 34
   * - ``parity_capture``
     - 200
     - 135
     - 45
     - 34
   * - ``linerate``
     - 125
     - 98
     - 90
     - 70
   * - ``pass_throughput``
     - 121
     - not taken
     - 87
     - 67
   * - ``random_pass``
     - 106
     - not taken
     - 59
     - 41
   * - ``overflow``
     - 100
     - 67
     - 32
     - 25
   * - ``throughput``
     - 94
     - not taken
     - 50
     - 40
   * - ``random``
     - 70
     - 63
     - 56
     - 35

All 58 top-level tests passed on seed 1 with the new stimulus, and so did
the ten randomized tests of ``make regress`` on seed 2. The seed 1 runs
took 2,032 s of CPU time together and the seed 2 runs 426 s. The rate
figures of ``throughput`` (768.0 Mpps), ``linerate`` (400.1 Gb/s) and the
three phases of ``pass_throughput`` did not change, and every test
measured its fixed latency of 52 cycles, or 90 with the second pass.
The small configuration's stimulus is byte for byte as before. Covergroup
bins were not counted, because no coverage build was made. The packets are
unchanged, but those sent in either segment may now start in the other,
because the receive driver's random stream advances every idle cycle.

The other long tests keep their length. ``throughput`` sends the 20,000
frames that the throughput target names, and ``linerate`` and
``pass_throughput`` give the line-rate figures of the README over their
stated packet counts. ``digest`` hashes twelve graphs with different
images at 160 cycles per SHA-256 block, and every load of ``epochs``
follows a reset, so neither repeats a check.

Two-core step figures
~~~~~~~~~~~~~~~~~~~~~

The steps below were run one at a time on release 1.3 with the rows m248
and m264 on small tests. Each was pinned with ``taskset -c 0,1`` and ran at
the job counts that ``.ci/run`` sets on two cores (two make jobs and two
Verilator jobs), and the compiler cache was empty before the first build.
Other builds kept the rest of the machine at a load average of 8 to 12, so
these CPU times are higher than on a quiet machine. The memory column gives
the largest resident set of one process.

.. list-table::
   :header-rows: 1
   :widths: 46 14 20 20

   * - step
     - CPU s
     - wall-clock
     - memory
   * - top-level testbench build, full size
     - 3,377
     - 37 min 7 s
     - 3.7 GB (Verilator), 4.2 GB (one compiler job)
   * - top-level testbench build, small configuration
     - 584
     - 5 min 42 s
     - 1.6 GB
   * - the 16 unit testbenches, each built and run
     - 2,227
     - 24 min 6 s
     - 3.0 GB (``unit_md_assemble``)
   * - ``make elab``, four jobs
     - 875
     - 13 min 52 s
     - 6.7 GB (the ``top`` job)
   * - ``make mutants``, compiles served by the cache
     - 5,025
     - 28 min 42 s
     - 2.9 GB
   * - proof of m038 at full size, alone
     - 1,000
     - 17 min 26 s
     - 1.6 GB
   * - ``pass_csum`` and ``pass_tunnels``, one run each
     - 80 and 74
     - 1 min 41 s and 1 min 32 s
     - 0.1 GB

The unit testbenches that took the most were ``unit_md_assemble`` (837 s),
``unit_cfg`` (296 s), ``unit_csum_window`` (177 s), ``unit_pass_handover``
(157 s) and ``unit_parse_stage`` (134 s). In the full-size build Verilator
ran alone for its first 6 min 20 s and the last compiler job ran alone for
its last 5 min 40 s. In the test stage these two stretches leave one core
to the work that runs beside the build at ``nice -n 10`` (lint, elab and
the unit testbenches), which takes about 56 CPU minutes, so it can fill
them. The largest set of processes that can meet in the test stage on two
cores is the Verilator step of the full-size build, the ``top`` job of
elab, the ``unit_md_assemble`` build and lint, about 15 GB together. The
two compiler jobs of the full-size build held at most 6.3 GB together.

The mutant copy now builds the 16 unit testbenches and the small
top-level testbench, exactly those that its rows name. It no longer builds
the full-size testbench (3,377 s above), generates no stimulus of the
full-size tests (78 s for all of them), and runs neither ``pass_csum`` nor
``pass_tunnels``, with no row and with m248 and m264. Those two rows now
take 3 to 4 s each on the small testbench, which the copy builds for other
rows anyway.

In the first ``make mutants`` run on two cores, with the copy's compiles
served only by the product's entries, the stage took 5,495 CPU s and
46 min 5 s. The proof of m038 at the full size ended undecided at its
wall-clock limit of 1,800 s, because it ran at ``nice -n 5`` beside the
copy's builds, and the stage failed. Alone on the same two cores that proof
took 1,000 CPU s. The proofs have since been limited in CPU time, as
*Equivalent and waived mutants*, section Proof of a row, describes. The second run, whose compiles the cache
of the first served, passed with 154 caught, 9 proved, 2 waived and 0
survived. Its proofs took 2,283 CPU s, of which m038 took 1,135 s at the
full size and 408 s at the small size, and its 14 ``unit_md_assemble``
rows ran for 1,254 s of wall-clock time between them. Apart from the last 50 s of each run, at
least two processes of the stage were running in every 5 s sample.

No 2-core clean-clone run of that tree was finished. The figures above, with the older ones
for lint (242 s), the 40 top-level tests (2,167 s) and seed 2 (about
570 s), add up to 260 to 270 CPU minutes on this loaded machine, which two
cores cannot run in 100 minutes. The last 8-core clean-clone run on a quiet
machine took 209.4 CPU minutes with the copy's full-size build and runs.
Without them, at about 63 CPU minutes by the figures above or 46 by the
older build figure of 2,445 s, that run would have taken 146 to 164 CPU
minutes, which needs 73 to 82 minutes of two busy cores. This is an
estimate, not a measured run.

Synthesis history
=================

``make synth`` times each unit alone at full size before placement, at the
ASAP7 slow corner and against the 2,604 ps clock, with the leaf units of
the top and of ``rpe_lane_tail`` as black boxes. The latest figures of
every unit, with their paths, are given in *Rosalind-PPE design*, section
Synthesis and timing. The figures of every release are kept here.

On release 1.0 every unit met the clock: ``rpe_parse_stage``,
``rpe_xmatch``, ``rpe_tlv``, ``rpe_lane_tail`` around its extractor and
assembler, ``rpe_md_extract``, ``rpe_md_assemble``, ``rpe_ingress``,
``rpe_egress``, ``rpe_cfg`` with the digest and statistics, and the top
around its leaf units. The worst slack was +210.9 ps, in
``rpe_parse_stage``. Later releases ran only the units below again, and a
unit that a release does not list kept its earlier figure.

.. list-table::
   :header-rows: 1
   :widths: 9 29 11 11 40

   * - release
     - unit
     - slack (ps)
     - cells
     - notes
   * - 1.1
     - ``rpe_csum_window``
     - +730.1
     - not recorded
     -
   * - 1.1
     - ``rpe_egress``
     - +775.7
     - not recorded
     -
   * - 1.2
     - ``rpe_toeplitz``
     - +1,003.1
     - 60,066
     - ``md`` through the area select, offset shift and product tree to
       the hash register
   * - 1.2
     - ``rpe_parse_stage`` with the hash profile check
     - +171.3
     - 103,861
     - next-protocol key to ``rpe_xmatch`` within its 900 ps budget, the
       same path as before
   * - 1.2
     - ``rpe_lane_tail``
     - +413.2
     - 169,384
     - ``rpe_csum_window`` inside, the extractor, assembler and hash unit
       as black boxes
   * - 1.2
     - ``rpe_cfg`` with the hash profile table
     - +900.3
     - 142,792
     -
   * - 1.3
     - ``rpe_parse_stage``
     - +201.6
     - 104,242
     -
   * - 1.3
     - ``rpe_xmatch`` with three comparator sets
     - +297.2
     - 160,561
     -
   * - 1.3
     - ``rpe_pass_handover`` with the window shift
     - +551.3
     - 126,826
     -
   * - 1.3
     - ``rpe_deep_capture``
     - +786.1
     - 17,030
     -
   * - 1.3
     - ``rpe_lane_tail`` of a head lane
     - +367.6
     - 170,210
     -
   * - 1.3
     - ``rpe_csum_window`` of a head lane
     - +718.8
     - 72,505
     -
   * - 1.3
     - ``rpe_egress`` with the lane output mux, the delay line to L2 and
       the non-zero scan of second-pass ICMPv4 ranges
     - +265.4
     - 113,868
     - on a macro write-enable net that layout buffers
   * - 1.3
     - ``rpe_lane_tail``, ``PASS`` = 1
     - +226.6
     - 187,190
     - from a copy of ``syn/synth.tcl``
   * - 1.3
     - ``rpe_csum_window``, ``PASS`` = 1
     - +380.2
     - 87,325
     - from a copy of ``syn/synth.tcl``
   * - 1.3
     - ``rpe_lane_delay``
     - +476.6
     - 9,557
     - 25 macros, one 38-cycle section at its defaults
   * - 1.3
     - ``rpe_pass_merge``
     - +941.3
     - 2,445
     -
   * - 1.3
     - ``rpe_cfg`` with the mode register
     - +870.2
     - 143,096
     -
   * - 1.3
     - ``rpe_ingress`` with the deep capture
     - +166.9
     - 68,182
     - 64 macros, through an unbuffered macro write-enable net
   * - 1.4
     - ``rpe_parse_stage`` with the layer validator
     - +220.1
     - 105,347
     -
   * - 1.4
     - ``rpe_lane_tail``
     - +366.8
     - 171,170
     -
   * - 1.4
     - ``rpe_egress``
     - +375.8
     - 114,678
     - on a macro write-enable net that layout buffers
   * - 1.4
     - ``rpe_cfg``
     - +917.4
     - 145,127
     -

On commit 4db37b5 of release 1.4 every unit of ``SYNTH_UNITS``, the top
included, and ``rpe_csum_window`` were run again on one tree, and their
figures replace the older ones in the design manual. The top missed setup there by 558.0 ps, on two
unbuffered macro enable nets.

The second-pass variants (``PASS`` = 1) were run from a copy of
``syn/synth.tcl`` with the parameter set, because ``make synth`` builds
each unit at its default parameters.

The lane tail was first run with its extractor and assembler inside it,
and that run was stopped after 15 minutes in the frontend on a loaded
machine. ``rpe_tlv`` skips the resource sharing pass, because that pass
ran for over 30 minutes on it without finishing.

Layout history
==============

``make pnr`` lays out ``rpe_xmatch`` at the small configuration and
``rpe_ingress`` at full size, from one config and SDC, and checks setup at
WC and hold at BC after routing at 2,604 ps. The flow, its constraints and
the figures of the latest runs are given in *Rosalind-PPE design*, section
Layout. Every run is kept here.

Transition match
----------------

``rpe_xmatch`` at the small configuration of release 1.2, with two
comparator sets, was routed in a clean run. It has 17,795 cells, setup
+316.5 ps at WC, hold +28.3 ps at BC and 0 DRC violations.

The three-lane ``rpe_xmatch`` of release 1.3 (``make pnr
PNR_UNITS=rpe_xmatch``) passed global routing with 20,957 cells, setup
+282.2 ps at WC, hold +26.5 ps at BC and no antenna violation. Its
detailed routing was stopped eight times when the shared build machine ran
short of memory.

A later clean run of the three-lane ``rpe_xmatch`` of release 1.3 (``make
pnr PNR_UNITS=rpe_xmatch PNR_CORES=4``) reached detailed routing in about
15 minutes. The kernel ended its detailed routing for memory in the second
optimisation iteration (1,177 violations left), at 6.5 GB, while testbench
builds ran beside it. The flow was started again on the same folder, so it
resumed from the global-route result, and it finished with 20,957 cells,
2,381.1 µm² at 42.4 % utilisation, setup +296.3 ps at WC (TNS 0), hold
+19.3 ps at BC and 0 DRC violations. ``make gate-test`` on that routed
netlist found 1,366 output bits unknown before reset and none after, and
``tb_xmatch`` passed its 60,000 checks (6,659 hits, 2,889 parity errors,
40,723 clean lookups and 115 copy mismatches).

``make gate-test`` passed on the routed two-lane netlist of release 1.2,
with 1,019 output bits unknown before reset and none after, and
``tb_xmatch`` passed its 40,000 checks. On the synthesized three-lane
netlist of release 1.3, before layout, 1,366 output bits were unknown
before reset and none after, and ``tb_xmatch`` passed its 60,000 checks,
with 1,309 hits in the second-pass lane. The gate harness declares the
three-lane ports itself, because Icarus 13.0 rejects the non-constant
indices in the package functions, and the target fails when the netlist
ports differ from the harness.

Units with SRAM macros
----------------------

``rpe_ingress`` holds the skid FIFO as 32 ``fakeregfile_64x64`` macros.
No unit with SRAM macros has a routed figure. The runs of ``rpe_ingress``
below are listed in the order they were made.

.. list-table::
   :header-rows: 1
   :widths: 14 14 24 16 32

   * - run
     - tree
     - settings
     - stopped in
     - figures
   * - ``rpe_ingress``, first
     - before the macro read flag gained its reset
     - macros placed by the macro placer along the die edge
     - clock tree synthesis, failed after 1 h 28 min
     - 64,794 cells, 32 macros. Setup met after detailed placement. The
       macros got their clock so late that 2,268 inputs missed hold at BC
       by up to 178 ps, and the 7,600 hold buffers that repair inserted
       could not be legalised
   * - ``rpe_ingress``, second
     - the same
     - macros in a central array (``syn/pnr/rpe_ingress/macro_place.tcl``)
     - global routing, still removing overflow
     - clock tree synthesis passed with 4,721 hold buffers, setup
       +778.0 ps at WC and no hold violation at BC
   * - ``rpe_ingress``, third
     - release 1.0
     - central array, the same settings, ``PNR_CORES=2``, load average 15
       to 50
     - before clock tree synthesis
     - global placement took 2 h 1 min and ended with 5.8 % of its routing
       tiles over capacity. Setup +782.1 ps at WC after resizing and
       +797.1 ps after detailed placement
   * - ``rpe_ingress``, fourth
     - release 1.1
     - central array, 30 % utilisation, placement density 0.50,
       ``PNR_CORES=4`` at ``nice -n 15`` beside other builds
     - after clock tree synthesis
     - global placement took 37 min and converged to an overflow of 0.10.
       Setup +714.6 ps at WC after detailed placement. Clock tree
       synthesis passed in 11 min with 2,729 hold buffers, setup +687.0 ps
       at WC and no hold violation at BC
   * - the fourth, resumed from its clock tree result
     - release 1.1
     - the same
     - detailed routing, 10 %
     - global routing finished after 1 h 52 min with 76,361 instances
       including 32 macros and 1,837 more hold buffers, setup +638.2 ps
       and hold −0.4 ps on 5 endpoints (TNS −0.5 ps) in the flow's
       global-route report. Detailed routing reached 10 % with 0
       violations after 5 min 35 s, and it was stopped when its memory
       grew to 16 GB of the machine's 24 GB while tests ran beside it
   * - ``rpe_ingress``, fifth
     - release 1.2
     - ``PNR_CORES=8`` beside unit builds
     - detailed routing, 20 %, ended by the kernel
     - clock tree synthesis in about 25 min (3,864 hold buffers, no setup
       violation). Global routing in 71 min with 551 more hold buffers,
       setup +562.7 ps in the flow's report and no antenna violation.
       Detailed routing had 0 violations at 20 % when the kernel ended it
       for memory (19.4 GB after 3 min, 24.3 GB at its peak)
   * - the fifth, resumed from its global-route result
     - release 1.2
     - three threads
     - detailed routing, 20 %
     - 18.6 GB at 20 %, stopped before the machine ran out
   * - ``rpe_skid_fifo`` alone (``syn/pnr/rpe_skid_fifo``)
     - not recorded
     - the same macros, array and utilisation, four threads
     - detailed routing, second iteration
     - 20,847 cells, 32 macros. Clock tree synthesis passed with 122 hold
       buffers, and global routing with setup +671.7 ps. Detailed routing
       at 14.9 GB ended its first iteration with 4,007 violations and was
       at 1,574 in the second when it was stopped after 9 min 25 s to free
       the machine for the release run

The first run failed because the macros, placed along the die edge, got
their clock late. With the macros in a central array, every later run that
reached clock tree synthesis passed it. The fifth run and its resumed run
show that detailed routing of ``rpe_ingress`` needs more than the 24 GB
of the build machine, whatever its thread count.

The macro placement script finds the FIFO columns by name under either
top. ``rpe_ingress`` with the deep capture RAMs has not been laid out. The
full-size ``rpe_xmatch``, ``rpe_egress`` and ``rpe_parse_stage`` were not
tried, because they are larger than one run on the build machine can take.

Release checks
==============

A release is checked by the three CI targets and by the targets that run
outside CI. The table gives, for each release whose checks were recorded,
what was run and what was not.

.. list-table::
   :header-rows: 1
   :widths: 10 55 35

   * - release
     - run
     - not run
   * - 1.2
     - ``make lint``, ``make elab``, ``make test`` (65 tests), ``make
       regress SEEDS=2`` (20 runs), ``make mutants``, ``make coverage``,
       ``make macro-test`` and ``make synth`` of the changed units
     - ``make pnr``, and the randomized tests on seeds other than 1 and 2
   * - 1.3
     - ``make lint``, ``make elab``, ``make test``, ``make mutants`` with 28
       rows drawn in the new and changed logic, ``make formal`` (56 runs,
       among them the second-pass header lemmas and the latency L2 at
       depth 50, on the final tree), ``make synth`` of every second-pass
       unit, ``make macro-test`` with the second pass, ``make pnr`` of the
       three-lane ``rpe_xmatch`` with ``make gate-test`` on its routed
       netlist, and ``make regress`` of the unit testbenches on seeds 1 to
       20 and of the top-level randomized tests on seeds 3 to 20, and
       ``make coverage`` of the final tree, and a clean-clone CI run on two
       cores
     - ``make coverage`` after the table loads of the stimulus were
       shortened

Earlier releases
================

The README gives the latest figure of each result. The figures of release
1.3 that it gave beside those of release 1.4 are kept below, and the
sections above hold the full record of each release.

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - figure
     - release 1.3
     - make target
   * - randomized tests over seeds
     - Seed 2 passed 26 of 26 runs in the clean-clone CI run. The unit
       testbenches passed 299 of 304 runs on seeds 1 and 3 to 20, and
       ``unit_csum_window`` failed on seeds 5, 6, 16, 19 and 20 on its own
       floor, with no mismatch of a result. The ten top-level randomized
       tests, ``random_pass`` (second pass on) among them, passed on seeds
       3 to 20 (180 of 180 runs, tree 343bdd6 for seeds 6 to 20). Details
       under Seeds.
     - ``make regress``
   * - CI run time, clean clone
     - 89 min 27 s on 2 cores and 32 min 13 s on 6, on a slower build
       machine than that of release 1.4. Details under Release 1.3 runs.
     - ``.ci/run``
