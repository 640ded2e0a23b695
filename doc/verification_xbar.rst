===========================
Crossbar Unit Verification
===========================

The crossbar testbench drives ``pbl_xbar`` from the specification and its port
list alone. It plays every source, every slice and every response destination,
and tracks each flit from the port where it enters to the port where it must
leave. The testbench is ``dv/xbar/tb.sv`` and is built twice.

.. list-table:: Builds
   :header-rows: 1

   * - Argument file
     - Test list
     - ``NUM_SM``
     - ``NUM_SLICE``
     - ``HOST_PORT``
   * - ``dv/xbar/tb.f``
     - ``dv/xbar/tests.txt``
     - 16
     - 16
     - 1
   * - ``dv/xbar/tb_4x4.f``
     - ``dv/xbar/tests_4x4.txt``
     - 4
     - 4
     - 0

1. Models
=========

Every random choice comes from one xorshift generator seeded from ``+seed``
and the test name. The SM partitions and the host partition are drawn at
random at the start, and the bucket table starts at its reset mapping (bucket
``b`` to slice ``b mod NUM_SLICE``).

The table lists the models.

.. list-table:: Testbench models
   :header-rows: 1

   * - Model
     - Behaviour
   * - Sources
     - Each source starts with ``XBAR_IN_DEPTH`` (8) credits, sends at most one
       flit per cycle while it holds a credit, and gets one back per
       ``o_src_credit`` pulse. Flits are LOAD, STORE and ATOMIC to a pool of
       256 lines, and from SMs also SYS_ACQ tokens. Each flit carries its
       source and a per-source number in its payload and, for tokens, the
       low bits of the number in ``txn``.
   * - Slices
     - Take up to ``SLICE_LANES`` (2) flits per cycle, lane 0 first, into one
       queue per partition of ``PARTQ_DEPTH`` (16) entries, and pop at most
       one entry per partition per cycle at a random rate, pulsing
       ``i_slice_credit``.
   * - Response sources
     - Each slice keeps up to four responses to random destinations and
       presents the oldest on ``i_rsp_valid`` until ``o_rsp_ready``. Each
       carries the slice and a number per slice and destination.
   * - Destinations
     - ``i_dst_ready`` is drawn at random every cycle.

2. Checks
=========

The table lists the checks and how each expected value is obtained.

.. list-table:: Checks
   :header-rows: 1

   * - Check
     - Expected
   * - Credits
     - A source never holds more than 8 credits, and all 8 are back when the
       crossbar is empty. A slice partition queue never holds more than 16
       flits.
   * - Header and payload
     - ``src`` is the source port, ``part`` is ``i_sm_part[src]`` or
       ``i_host_part``, ``bucket`` is ``bucket_of(line)``. Every other header
       field and the 32 B payload arrive as sent (a token's payload is not
       compared).
   * - Routing
     - A flit reaches slice ``i_bucket_slice[bucket_of(line)]`` under the
       table in force when it was sent.
   * - Order and loss
     - Per source and slice, flits arrive in the order they were sent, with
       none missing or repeated. A token is expected at every slice in its
       place in that order, so each copy follows the source's earlier flits
       to that slice and precedes its later ones.
   * - Responses
     - A response leaves on the port named by its ``dst``, in order per slice
       and destination, with none missing or repeated.
   * - Starvation
     - No flit or response waits more than 4,000 cycles. At the end every
       queue is empty.
   * - Reset
     - From the second cycle of reset on, ``o_src_credit``, ``o_slice_valid``
       and ``o_dst_valid`` are low. The ``reset_ready`` test also requires
       ``o_rsp_ready`` to be low.

A bucket being moved is tracked on its own. Its flits must arrive in order per
source, at the old slice only before that source's drain token, and at the
new slice only after release. Exactly one TOKEN_DRAIN from every source must
reach the drain slice.

3. Tests
========

The table lists the tests. A name ending in ``_<n>`` runs the test of that
name with a different seed.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - Traffic and extra checks
   * - ``rand_basic``
     - 3,000 cycles of random traffic at 60% source load
   * - ``rand_slow``
     - 4,000 cycles with slow slice pops (15%) and slow destinations (30%)
   * - ``rand_fast``
     - 3,000 cycles with every source, slice and destination at full rate
   * - ``table_change``
     - Four times: traffic, drain, new random bucket table, traffic
   * - ``rand_reset``
     - Three resets in mid-traffic, with every model cleared
   * - ``reset_ready``
     - As ``rand_reset``, also requiring ``o_rsp_ready`` low in reset, as the
       crossbar section document states
   * - ``tokens``
     - 30% of SM flits are SYS_ACQ tokens
   * - ``migrate``
     - Three bucket moves under traffic: hold, drain request, wait for
       ``o_drain_sent`` and the drain tokens, new table entry, release, wait
       for ``o_hold_empty``
   * - ``drain_hold_full``
     - As ``migrate``, but between hold and drain request one source sends
       only to the held bucket for 20 to 200 cycles, so its hold queue fills
       before the drain request. The drain must still complete
   * - ``uniform``
     - Every slice always has a response for a random SM, every SM is ready.
       Prints the delivered fraction of ``min(NUM_SM, NUM_SLICE)`` flits per
       cycle over 4,000 cycles and fails below 85%
   * - ``hot_port``
     - Half of all responses go to one port. Each slice must get at least half
       the share of the best-served slice at that port, and no other port may
       starve

4. Results
==========

The table gives the last recorded run of both builds with runner seeds 1, 2
and 3.

.. list-table:: Results
   :header-rows: 1

   * - Build
     - Tests
     - Runs passed
     - Runs failed
   * - ``tb.f`` (16 x 16, host port)
     - 14
     - 42
     - 0
   * - ``tb_4x4.f`` (4 x 4)
     - 14
     - 42
     - 0

Before the current design, ``drain_hold_full`` never completed: a source
whose hold queue was full stalled its input with the drain token behind it,
so ``o_drain_sent`` never rose. The drain token now passes a held flit that
is stuck at a full hold queue.

The ``uniform`` test delivered 96.0% of 16 x 32 B/clk in the 16 x 16 build and
98.8% of 4 x 32 B/clk in the 4 x 4 build (seed 1). In ``hot_port`` (seed 1,
16 x 16) the slices got between 404 and 407 flits each through the hot port.

A test is run as ``Vtb +test=<name> +seed=<n> +verilator+seed+<n>
+verilator+rand+reset+2``, and ``+trace`` prints every flit sent and received
and each migration step. The lint waivers for the testbench are in ``dv/xbar/waivers.vlt``, each with
its reason, and slang reads the testbench with the crossbar sources with no
error or warning.

5. Limits
=========

The migration handshake follows the crossbar section document (section 6):
``i_drain_req`` and ``i_release`` are one-cycle pulses, the hold bit is
cleared and the new table entry written in the release cycle, and the test
waits for ``o_drain_sent`` and then ``o_hold_empty``. Responses from the slice
model are not tied to the requests it received, and the host port, when
present, is port ``NUM_SM``, which is ``HOST_SRC`` only in the 16 x 16 build.
