=====================
L1 Unit Verification
=====================

The L1 unit testbench drives one ``pbl_l1`` from the specification alone. It
plays the SM, the shared-memory unit and everything behind the crossbar port,
and a reference model of the memory decides whether every response is legal.
The testbench is in ``dv/l1`` and is built twice, once per argument file.

.. list-table:: Builds
   :header-rows: 1

   * - Argument file
     - Test list
     - ``VARIANT``
     - ``NUM_SLICE``
   * - ``dv/l1/tb.f``
     - ``dv/l1/tests.txt``
     - ``VARIANT_D``
     - 16
   * - ``dv/l1/tb_i4.f``
     - ``dv/l1/tests_i4.txt``
     - ``VARIANT_I``
     - 4
   * - ``dv/l1/tb_i16.f``
     - ``dv/l1/tests_i16.txt``
     - ``VARIANT_I``
     - 16

1. Structure
============

The top module ``tb`` holds the device, the SM driver, the shared-memory driver
and the scoreboard. The crossbar and slices are modelled in
``pbl_l1_xbar_bfm``, and ``pbl_l1_ref_pkg`` holds the memory reference, the
request records and the atomic reference. Every random choice comes from one
xorshift generator seeded from ``+seed`` and the test name, so a run depends on
nothing else. All models act on the rising clock edge, and directed test steps
act on the falling edge.

The table lists the models and what each one does.

.. list-table:: Testbench models
   :header-rows: 1

   * - Model
     - Behaviour
   * - SM driver
     - Presents one request at a time and holds it stable until accepted.
       Random traffic picks a warp that has no fence outstanding and fewer
       than its cap of open requests, so a warp issues nothing after a fence
       until the fence is answered. Loads at every scope, stores with full,
       sector, byte-run, word and scattered masks, all twelve atomics at both
       widths, and fences of both kinds at every scope.
   * - Response backpressure
     - ``i_sm_rsp_ready`` is dropped at random, for at most 3 cycles in a row
       unless a test sets a longer run.
   * - Crossbar input
     - Takes one flit per cycle into an 8-entry queue, fails a flit sent
       without a credit, and moves the head to its slice at a random rate,
       pulsing ``i_xreq_credit``. A TOKEN flit is copied to every slice.
   * - Slices
     - ``NUM_SLICE`` in-order queues in front of one flat memory image. The
       slice is ``bucket_of(line) mod NUM_SLICE``. A request acts on the image
       when its slice takes it, and its responses leave after a random latency,
       in order per slice and in random order across slices. When a directed
       test holds the responses of a line, later responses of that line wait
       behind them and the slice's other responses and token answers pass.
   * - Responses to the L1
     - One flit per cycle, with random idle cycles. ``o_xrsp_ready`` low for
       more than 256 cycles fails the test.
   * - Shared-memory driver
     - Random reads and writes over all eight ways with its own copy of the
       carveout rows, and whole-row writes to rows that a test names. A read is checked two cycles after ``i_smem_en``, only
       on sectors written since the row last entered the carveout. Rows
       outside the carveout must read as zero.
   * - Sequencer
     - Raises ``i_quiesce_req``, waits for ``o_quiesced``, changes
       ``i_carveout`` and drops the request. The SM side answers
       ``o_sm_idle_req`` with ``i_sm_idle_ack`` once it has no request
       presented.

2. Reference model
==================

2.1 Memory image
----------------

Every byte keeps the list of values it has held at L2, each tagged with a
global write sequence number taken when the slice model applies the write. A
byte that was never written starts with a value derived from the seed and its
address, so memory starts random. Each accepted SM store or atomic is given a
write number and stays pending per byte, in acceptance order, until its flit is
applied. A write that reaches L2 while an older SM write to the same byte is
still pending fails the test, which checks same-address order from the L1
through the slices.

Writes by other agents are applied straight to the image by the tests, with no
SM involved. They stand for stores of other SMs or the host.

2.2 Legal load values
---------------------

Each byte of a load response must be a legal value, computed from the state
captured when the load was accepted:

* the warp's bound: the sequence number of L2 at its last GPU or SYS acquire,
  taken at the later of the acquire's acceptance and the answer to the warp's
  last earlier load or atomic;
* for a GPU- or SYS-scope load, the sequence number of L2 at acceptance;
* the newest store or atomic of the SM (any warp) to that byte accepted before
  the load, which the interface specification requires every later load of
  the SM to see.

The acquire bound is taken at that reference cycle, not at the response,
because a miss of another warp allocated after the bump may read L2 just
before the response and legally answer later loads of the warp.

A value is legal when it is an L2 value no older than the newest of these
bounds, or the value of an SM store that has not yet reached L2. When that
newest SM write has not reached L2 yet, only it and later SM stores are legal,
and a pending atomic has no legal value, so a load that overtakes an earlier
atomic of the SM fails. Writes of the same warp accepted
after the load are never legal. Bytes outside the requested sectors must be
zero.

2.3 Other expected values
-------------------------

The table gives the expected value or event for every other response and flit.

.. list-table:: Expected results
   :header-rows: 1

   * - Item
     - Expected
   * - STORE flit
     - One per sector with enabled bytes, in acceptance order per sector, with
       that sector's byte mask and data
   * - ATOMIC flit
     - One per atomic, in acceptance order per line, sector one-hot, word
       byte mask, operation, width, operand in bits 63:0 and compare value in
       bits 127:64
   * - LOAD flit
     - Non-empty sector mask and a scope other than 3
   * - Store response
     - Zero data, after every ACK of the store was accepted; ``ERR_DATA`` when
       the slice model set an error on any of its ACK flits, else
       ``ERR_NONE``
   * - Atomic response
     - The old value computed by the slice model, after the ATOMIC response
       flit was accepted, or ``ERR_DATA`` when its sector is marked for an
       error injection
   * - Load response
     - ``ERR_DATA`` exactly when a requested sector is marked for an error
       injection, else legal data
   * - Malformed request
     - ``ERR_MALFORMED`` and no flit. The malformed cases are those of the L1
       section document: scope 3, empty masks, misaligned atomics, a 64-bit
       floating-point atomic and an ``amo_op`` above ``AMO_FADD16X2``
   * - Any response
     - Exactly one per accepted request, with its op, warp and tag, held
       stable until accepted. A request unanswered for 20,000 cycles fails

The slice model computes atomic results with its own reference of the twelve
operations. Integer results are exact. Floating-point adds go through double
precision with rounding to nearest even and are not a bit-exact reference for
L2, which does not matter here because the L1 only passes the old value on.

2.4 Fences
----------

The testbench counts every warp's open loads and atomics and every SM store not
yet acknowledged, and checks each fence response against the table below. The
reference cycle of a fence is the later of its acceptance and the answer to
the warp's last earlier load or atomic. Latency is measured to the first cycle
in which the response is valid, and a latency check is skipped (and counted as
skipped) when ``i_sm_rsp_ready`` was low since the reference cycle.

.. list-table:: Fence checks
   :header-rows: 1

   * - Fence
     - Condition at the response
     - Latency limit
   * - CTA acquire, CTA release
     - No earlier load or atomic of the warp open
     - Printed only
   * - GPU acquire, SYS acquire in D
     - As CTA; the warp's bound is then raised
     - 4 cycles after the reference cycle
   * - SYS acquire in I
     - As CTA, and all ``NUM_SLICE`` answers to a SYS_ACQ token sent after
       acceptance were accepted before the response
     - Printed only, counted from the last token answer
   * - GPU and SYS release
     - As CTA, and every SM store accepted before the release was
       acknowledged before the response
     - 10 cycles after the last of those acknowledgements

Every test prints a latency histogram per fence type.

2.5 Reset
---------

A reset drops every open request without a response, drops SM writes that had
not reached L2, and raises every warp's bound to the current L2 state, so a
stale hit after reset fails. From the second cycle of reset on,
``o_sm_req_ready``, ``o_sm_rsp_valid`` and ``o_xreq_valid`` must be low, and
``o_sm_req_ready`` must stay low until ``o_init_done``. The init walk must end
within 4,096 cycles. The SM driver keeps a request presented across the reset,
so the first request is taken in the first cycle that ``o_sm_req_ready`` is
high, and it must be high within 16 cycles of ``o_init_done``.

3. Tests
========

The table lists the directed tests. Each ends with a drain, which waits until
every request is answered and every expected flit was sent.

.. list-table:: Directed tests
   :header-rows: 1

   * - Test
     - Sequence and check
   * - ``dr01``
     - Two CTA misses with their responses held, a new value written at L2,
       then eight GPU acquires from eight other warps, one after another. A
       load after the acquires must send a new LOAD flit (no merge into the
       old MSHR) and return the new value. After the other old fill has
       returned, a later CTA load of that line must miss again (the fill was
       not installed) and return the new value.
   * - ``dr01_sys``
     - As ``dr01`` with SYS acquires, which in variant I go through the
       SYS_ACQ token round trip while the old fills are still out
   * - ``dr02``
     - Acquire storm: CTA loads of 8 hot lines every cycle from 32 warps while
       16 other warps issue GPU acquires every 12 cycles, then every 3 cycles.
       At least 200 acquires, each within 4 cycles, with the histogram printed.
   * - ``dr06``
     - Nine warps load one missing line: at least two LOAD flits and the same
       data for all nine. Then 33 misses with every response frozen: at most
       32 line fetches outstanding and the 33rd unanswered until the fills
       return, all within the watchdog.
   * - ``dr07``
     - Two-warp WRC at GPU and at SYS scope: warp a stores with its ACK held,
       warp b loads the line and must see the store, then releases. The
       release must still be open 60 cycles later and complete within 10
       cycles of the ACK.
   * - ``dr09``
     - A fill is released and a store to the line is issued at every offset
       from 3 cycles before the release to 12 cycles after it, with full-line,
       one-sector and random masks. The storing warp's next load and a load 20
       cycles later must return the stored bytes.
   * - ``rv2_store_behind_install``
     - As ``dr09``, with the store offset counted from the handshake of the
       last fill flit, 0 to 8 cycles, which covers a store two cycles behind
       the install.
   * - ``rv5_gpu_poll``
     - A warp polls a cached line with GPU and SYS loads while the value is
       rewritten at L2 every fourth poll; every poll must return the current
       value. Then a GPU load beside an open stale CTA miss must send its own
       LOAD flit and return the new value.
   * - ``rv6_acquire16``
     - Sixteen GPU acquires in consecutive cycles after the cached lines were
       rewritten at L2, each within 4 cycles; then every warp's CTA loads
       must return the new values.
   * - ``partial_merge``
     - A store of part of one sector followed at once by a CTA load of the
       whole line, with the line cached, not cached, and missing with its
       response held. The load must return the stored bytes.
   * - ``malformed``
     - 47 malformed requests of every kind, interleaved with well-formed loads
       of the same line. Each gets ``ERR_MALFORMED`` and exactly the 8
       well-formed loads send LOAD flits.
   * - ``fill_err``
     - A sector marked for a read error: loads that need it get ``ERR_DATA``,
       including two merged into one MSHR, and a load of the other sector
       does not. After the error is cleared, a load of the sector must miss.
   * - ``smem_hits``
     - Carveout code 2, shared-memory access in every cycle beside a stream of
       CTA hits. At least 1,800 requests must be accepted in 2,000 cycles and
       at least 500 shared-memory reads checked.
   * - ``carveout``
     - 6,000 random requests with shared-memory traffic and five carveout changes
       through the quiesce handshake. At ``o_quiesced`` no request may be open
       and no flit in flight.
   * - ``partial_load``
     - A store that covers part of one or more sectors of a cached line, with
       a load of the line directly behind it, from the same or another warp.
       The load must return the stored bytes, and its other bytes must equal
       the model's L2 line once every store is acknowledged.
   * - ``partial_b2b``
     - Two to six partial stores back to back to one sector of a cached line,
       then a load of the sector right behind them and another after the
       drain. Both must equal the model's line after the stores.
   * - ``merge_install``
     - As ``dr09`` and ``rv2_store_behind_install``, with masks that always
       leave a sector partly written, so the merge write-back races the
       install of the same line.
   * - ``dr14``
     - Lines A and B in ways 0 and 1 of an empty set (one bank row pair). A
       partial store hit on A is followed by the install of B (fill released
       from 3 cycles before to 6 cycles after the store), by a load of B, or
       by stores to B and A, at every distance from 0 to 6 cycles. Loads of A
       and B must return the stored bytes and the model's lines. A monitor
       counts the cases where an install, a load and a store of the same way
       pair is in P2 while the merge write-back is in P4 (the closest they can
       come), and the test fails unless each occurred.
   * - ``dr15``
     - A load of a line directly, one, two and three slots behind an atomic to
       it; and loads of all eight lines of a full set issued from 3 cycles
       before to 8 cycles after the fill whose install evicts one of them.
       Every value is checked by the model.
   * - ``dr16``
     - CoRR at GPU and SYS scope: a scoped load must return the model's line,
       and the CTA-scope load after it the same line, with a cached copy and a
       same-sector store, with an older MSHR closed by a store, and with two
       MSHRs of the line completing out of order (the older fill held by
       transaction).
   * - ``dr19``
     - Twelve bursts of eight warps answered from one fill, beside a stream of
       CTA hits, with GPU acquires and GPU or SYS releases (each behind a
       store) issued every 3 cycles around each burst. Every acquire within 4
       cycles and every release within 10 cycles of its last acknowledgement,
       with at least 40 of each measured.
   * - ``hit_bw``
     - Back-to-back CTA hits of 16 cached lines for 2,000 cycles: one request
       accepted and one 128 B response returned in every cycle. Then the same
       with SM backpressure: a 128 B response in every cycle in which
       ``i_sm_rsp_ready`` is high.
   * - ``ans_bw``
     - 32 rounds of eight CTA loads of different warps waiting on one held
       fill, then 16 rounds of two such fills released together, three
       quarters of each under SM backpressure. Without backpressure the
       first answer must be accepted 4 cycles after the last flit of the
       fill that completes first. In every round the answers must use every
       cycle from the first to the last in which ``i_sm_rsp_ready`` is high.
       The answer skid register must be full in at least one cycle.
   * - ``ack_err``
     - Stores to lines with an error set on the ACK of one sector, each
       followed by a GPU or SYS release. Stores with an errored ACK must
       answer ``ERR_DATA`` and the releases must still complete.
   * - ``carve_seq``
     - Carveout 0, then 2, 6 and 0 ways, each change through the quiesce
       handshake. Before each change the eight lines of one set are loaded,
       after it the carveout rows of that set are written through the
       shared-memory port and the lines are loaded again, then 1,500 random
       requests run. A load that hit a way that moved would return
       shared-memory data and fail the model.

The table lists the random tests. A name ending in ``_<n>`` runs the test of
that name with a different seed. Each starts from a random carveout code.

.. list-table:: Random tests
   :header-rows: 1

   * - Test
     - Traffic
   * - ``rand_basic``
     - 10,000 requests from 16 warps over 64 lines, 48 of them in four L1 sets
       so that lines are evicted
   * - ``rand_bp``
     - 6,000 requests with SM response backpressure, slow credits and slow
       responses up to 60 cycles
   * - ``rand_ext``
     - 10,000 requests with writes by other agents at L2 in 4% of cycles and
       more GPU and SYS scope
   * - ``rand_err``
     - 6,000 requests with errors on four sectors, seen by loads and atomics
   * - ``rand_reset``
     - 8,000 requests with three resets in mid-traffic, each with a request
       presented across it, and shared-memory traffic
   * - ``reset_first``
     - 12 one-cycle resets under traffic and response backpressure, each in a
       cycle where a request meets a ready port; the request ready and the
       response ready are low in every reset cycle, and the request is taken
       after the init walk and answered once
   * - ``rand_warps``
     - 10,000 requests from all 64 warps
   * - ``rand_malformed``
     - 6,000 requests of which 6% are malformed
   * - ``rand_ackerr``
     - 6,000 requests with an error on 5% of ACK flits
   * - ``rand_full``
     - 5,000 requests with slow credits, slice latency of 40 to 300 cycles and
       SM backpressure in runs of up to 12 cycles, then 5,000 mostly hitting
       requests with backpressure in runs of up to 20 cycles. The MSHRs, the
       outbound queue and the hit response buffer must each be found full at
       P0 in some cycle.

Every test runs with the RTL assertions on. Those of ``pbl_l1_pipe`` check
that an operation in P3 always has the MSHR, outbound entry and response entry
it was admitted with (``a_no_replay``), that P1 to P4 move every cycle, and
that a merge write meets an empty P3.

The table lists the tests that cover the L1 cases of the design review.

.. list-table:: Design review cases
   :header-rows: 1

   * - Case
     - Tests
   * - DR-09, store arriving across an install
     - ``dr09`` (offsets -3 to 12), ``rv2_store_behind_install``,
       ``merge_install``
   * - DR-14, merge write against the next access of the way pair
     - ``dr14``, ``partial_load``, ``partial_b2b``, ``merge_install``
   * - DR-15, tag write retired two stages ahead
     - ``dr15``
   * - DR-16, CoRR after a scoped load
     - ``dr16``, ``rv5_gpu_poll``
   * - DR-18, no replay from P3
     - ``a_no_replay`` in every test, ``rand_full``, ``rand_full_2``,
       ``rand_bp``
   * - DR-19, fence latency beside hits and answer bursts
     - ``dr19``, ``dr02``, ``rv6_acquire16``

4. Running
==========

A test is run as ``Vtb +test=<name> +seed=<n> +verilator+seed+<n>
+verilator+rand+reset+2``. ``+trace`` prints every accepted request, response
and flit. The testbench prints one closing line, ``TEST PASSED <name>`` or
``TEST FAILED <name>: <reason>``.

The Verilator lint waivers for the testbench files are in ``dv/l1/waivers.vlt``,
each with its reason, and apply to those files only. slang reads the
testbench with the L1 sources with no error or warning.

5. Results
==========

The table gives the last recorded run of the three builds with runner seed 1
(``dv/run.py l1 --long``). Each build was compiled with the Verilator flags of ``dv/run.py``, one
build at a time, and every line of its test list was run with the same pass
rule (``TEST PASSED <name>``, exit code 0, no assertion or error message).

.. list-table:: Results
   :header-rows: 1

   * - Build
     - Tests
     - Runs passed
     - Runs failed
   * - ``tb.f`` (D, 16 slices)
     - 44
     - 44
     - 0
   * - ``tb_i4.f`` (I, 4 slices)
     - 40
     - 40
     - 0
   * - ``tb_i16.f`` (I, 16 slices)
     - 13
     - 13
     - 0

The largest fence latencies measured in these runs are given below. Each is
counted as section 2.4 describes.

.. list-table:: Largest measured fence latency (cycles)
   :header-rows: 1

   * - Fence
     - Largest
     - Limit
   * - GPU acquire
     - 4
     - 4
   * - SYS acquire (D)
     - 4
     - 4
   * - SYS acquire (I), after the last token answer
     - 12 (4 slices), 14 (16 slices)
     - none
   * - GPU release, after the last acknowledgement
     - 8
     - 10
   * - SYS release, after the last acknowledgement
     - 8
     - 10

The table gives the measured figures of the seed 1 run of ``tb.f``.

.. list-table:: Measured figures, ``tb.f`` seed 1
   :header-rows: 1

   * - Test
     - Result
   * - ``hit_bw``, back-to-back hits
     - 2,000 requests accepted and 2,000 lines of 128 B returned in 2,000
       cycles
   * - ``hit_bw``, with SM backpressure
     - 1,381 lines returned in the 1,381 cycles with ``i_sm_rsp_ready`` high
   * - ``dr19``
     - 137 GPU acquires, all within 3 cycles; 156 GPU and SYS releases, all
       within 5 cycles of the last acknowledgement
   * - ``dr02``
     - 291 acquires beside 1,138 hit-stream loads
   * - ``ans_bw``
     - 512 answers in 48 bursts, each using every cycle with
       ``i_sm_rsp_ready`` high, 36 of them stretched by backpressure; the
       skid register was full in 273 cycles
   * - ``dr06``
     - Exactly 32 line fetches held while responses were frozen
   * - ``smem_hits``
     - 1,999 requests in 2,000 cycles beside 1,069 checked shared-memory
       reads
   * - ``rand_full``
     - P0 found the MSHRs full in 18,799 cycles, the outbound queue in 3,811
       and the hit response buffer in 6,457
   * - ``rand_ackerr``
     - 142 stores answered ``ERR_DATA``
   * - ``dr14``
     - Right behind a merge write-back on the same way pair: 1 install, 10
       loads and 10 stores

With the empty slot after a partial store removed from P0 (one deliberate RTL
fault, ``tb.f``, seed 1), ``a_merge_slot_empty`` failed in ``dr14``,
``partial_load``, ``partial_b2b``, ``merge_install`` and ``rand_basic``. Run
again with assertions off (``+verilator+noassert``), ``dr14``,
``partial_load`` and ``partial_b2b`` each failed on a load value that the
model does not allow.

With the skid register made to drop its answer (one deliberate RTL fault,
``tb.f``, seed 1), ``a_ans_stable`` failed in ``ans_bw``, ``rand_bp`` and
``rand_full``. With the skid register made to keep its answer after the
grant, ``a_ans_in_order`` failed in ``ans_bw``.

Earlier versions of the checks were also run against deliberately wrong slice
models (a corrupted data byte, stale data on GPU loads, a wrong atomic old
value), and each was caught by ``rand_basic`` and ``rand_ext``. That was not
repeated for this version.

6. Limits
=========

The testbench does not check that a CTA release waits for the warp's stores to
pass P3, because P3 is not visible at the ports. CTA-scope message passing
between warps is not part of the legal-value bound, so a CTA acquire does not
raise it. The latency limits are not checked while the SM holds
``i_sm_rsp_ready`` low, as section 2.4 describes. Two monitors read signals
inside ``pbl_l1_pipe``, only to confirm that a test reached its case: the
admission signals for MSHR, outbound queue and response buffer room
(``rand_full``) and the P2 and P4 stages around a merge write-back (``dr14``).
Every other check uses the ports.
