=========================
Crossbar (``pbl_xbar``)
=========================

The crossbar joins the NUM_SM SM ports and, when ``HOST_PORT`` is set, the
host port to the NUM_SLICE L2 slices. It has two independent networks. The
request network carries flits from the sources to the slices under credits,
hashes each line to a bucket, looks the bucket up in the bucket table and
broadcasts tokens. The response network carries flits from the slices back to
the sources through virtual output queues at each slice and a pipelined
separable allocator. Both networks move 32 B payloads, which are kept in RAM
behind ``pbl_sram_2p``, while headers and pointers are kept in flops.

The table lists the modules in compile order. All of them follow
``pbl_pkg.sv`` and use ``pbl_fifo``, ``pbl_rr_arb`` and ``pbl_sram_2p``.

.. list-table:: Modules and file order
   :header-rows: 1

   * - File
     - Contents
     - Instances
   * - ``pbl_xbar_in.sv``
     - Input FIFO, payload slots, route stage, hold queue, drain token
     - One per source
   * - ``pbl_xbar_out.sv``
     - Two-lane arbiter, partition credits and lane registers
     - One per slice
   * - ``pbl_xbar_voq.sv``
     - Response buffer with per-destination linked lists
     - One per slice
   * - ``pbl_xbar_alloc.sv``
     - Request, grant and accept stages of the response allocator
     - One
   * - ``pbl_xbar_dst.sv``
     - Destination buffer and valid/ready output
     - One per destination port
   * - ``pbl_xbar.sv``
     - Top level, drain completion and destination multiplexers
     - One

1. Parameters and sizes
=======================

The top-level parameters are ``NUM_SM``, ``NUM_SLICE`` and ``HOST_PORT``.
``NUM_SRC`` is ``NUM_SM`` plus one when ``HOST_PORT`` is set, and the host is
port index ``NUM_SM``. The host port is named by ``HOST_SRC`` (16) in the
``src`` and ``dst`` header fields in every build.

The table gives the fixed sizes.

.. list-table:: Sizes
   :header-rows: 1

   * - Resource
     - Size
     - Storage
   * - Input FIFO per source (credits at reset)
     - 8 flits (``XBAR_IN_DEPTH``)
     - Headers in flops
   * - Hold queue per source
     - 8 flits
     - Headers in flops
   * - Payload slots per source
     - 17 x 32 B
     - ``pbl_sram_2p``
   * - Lanes per slice output
     - 2 (``SLICE_LANES``)
     - Lane registers
   * - Credits per slice and partition (at reset)
     - 16 (``PARTQ_DEPTH``)
     - Counters
   * - Response buffer per slice
     - 64 flits, shared by all destinations
     - Two copies of a 64 x 256 ``pbl_sram_2p``, headers and links in flops
   * - Destination buffer per port
     - 8 flits
     - ``pbl_sram_2p``, headers in flops

The payload slots cover the input FIFO, the hold queue and one released flit
in the route stage while the FIFO has filled again behind it.

2. Ports
========

The port list is fixed. The table describes each group.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``i_src_valid``, ``i_src_flit``
     - in
     - One request flit per source per cycle, sent only while the source holds
       a credit
   * - ``o_src_credit``
     - out
     - One-cycle pulse per flit that leaves the input FIFO
   * - ``o_slice_valid``, ``o_slice_flit``
     - out
     - Up to two flits per slice per cycle, no ready
   * - ``i_slice_credit``
     - in
     - One pulse returns one credit of a slice partition queue
   * - ``i_rsp_valid``, ``i_rsp_flit``, ``o_rsp_ready``
     - in, in, out
     - One response flit per slice per cycle, valid/ready
   * - ``o_dst_valid``, ``o_dst_flit``, ``i_dst_ready``
     - out, out, in
     - One response flit per destination port per cycle, valid/ready
   * - ``i_bucket_slice``
     - in
     - Bucket table, one slice number per bucket
   * - ``i_sm_part``, ``i_host_part``
     - in
     - Partition of each SM and of the host port
   * - ``i_hold_mask``
     - in
     - Held buckets (section 6)
   * - ``i_drain_req``, ``i_drain_slice``, ``o_drain_sent``
     - in, in, out
     - Drain request pulse, its slice, and completion pulse (section 6)
   * - ``i_release``, ``o_hold_empty``
     - in, out
     - Release pulse and hold status (section 6)

3. Request network
==================

3.1 Input stage
---------------

A flit presented on ``i_src_valid`` is written in the same cycle into the
source's input FIFO, its payload into a free slot of the source's payload RAM.
The input stage overwrites three header fields and passes all others
unchanged.

.. list-table:: Header fields written by the input stage
   :header-rows: 1

   * - Field
     - Value
   * - ``src``
     - SM number, or ``HOST_SRC`` for the host port
   * - ``part``
     - ``i_sm_part[s]`` for SM ``s``, or ``i_host_part``, sampled at arrival
   * - ``bucket``
     - ``bucket_of(line)``

A source must send only while it holds a credit. It starts with 8 credits
after reset, and each ``o_src_credit`` pulse returns one.

3.2 Routing
-----------

The head of the input FIFO moves into a route stage, one flit per cycle. The
route stage reads ``i_bucket_slice[bucket]`` and ``i_hold_mask[bucket]`` in the
cycle the flit enters it, so the table and the hold mask in force in that
cycle decide the flit's slice, or that it is held. A LOAD, STORE or ATOMIC flit
goes to one slice. A TOKEN flit from a source goes to every slice (section 5).
A held flit goes to the hold queue (section 6). The flit leaves the route
stage when every copy has been granted, or when it has entered the hold queue,
and ``o_src_credit`` pulses in the next cycle. A released flit returns no
credit, because its credit was returned when it entered the hold queue.

An entry of ``i_bucket_slice`` must be below NUM_SLICE. It may change only for
a held bucket (section 6) or while no flit of that bucket is in the request
network.

3.3 Slice outputs and credits
-----------------------------

Each slice output arbitrates among the route stages that request it and grants
up to two per cycle. Lane 0 takes the first requester at or after its
round-robin pointer, lane 1 the first requester at or below the pointer of a
second arbiter that scans in the opposite direction. When both pick the same
source, lane 1 stays idle. Each granted flit appears on its lane in the next
cycle, with its payload read from the source's payload RAM. The two lanes of
one cycle always carry flits of different sources.

The output keeps one credit counter per partition queue of the slice, 16 at
reset. A grant takes one credit of the flit's ``part``, and an
``i_slice_credit`` pulse returns one. Lane 0 needs one credit and lane 1 needs
two, so the two lanes never overdraw a partition between them. A source whose
flit waits for a credit stalls, and so do only the sources whose route stage
holds a flit for that slice and partition.

4. Ordering guarantees
======================

The crossbar gives the following guarantees for the request network.

* Flits of one source to one slice reach the slice in the order the source
  sent them. The only exception is a flit that was held: it is sent after its
  release and can follow later flits of other buckets.
* Flits of one source and one bucket always keep their order, across holds and
  releases, so requests of one SM to one line keep their order.
* A token copy reaches each slice after every earlier flit of its source to
  that slice and before every later one.
* No flit is lost or duplicated, except that a token is copied once per slice.

For the response network, flits from one slice to one destination port leave
in the order the slice presented them. Flits from different slices to one port
have no defined order.

5. Token broadcast
==================

A TOKEN flit from a source (``token`` = TOKEN_SYS_ACQ) is copied to every
slice. The token waits in the route stage, where every slice output sees it as
a request. Each copy is granted separately, and several copies may be granted
in one cycle. The source's later flits stay behind the token in the input FIFO
until the last copy has been granted, so none of them can pass a copy. Tokens
are never held, and they pass flits waiting in the hold queue.

6. Hold, drain and release
==========================

The reconfiguration sequencer moves a bucket from an old slice to a new slice
with the sequence below. Every step must be performed in this order.

.. list-table:: Bucket migration sequence
   :header-rows: 1

   * - Step
     - Action by the sequencer
     - Crossbar behaviour
   * - 1
     - Set ``i_hold_mask[b]`` for every moving bucket ``b``, no later than the
       cycle of step 2
     - From that cycle, every flit of a held bucket that enters a route stage
       goes to that source's hold queue. Other flits pass.
   * - 2
     - Pulse ``i_drain_req`` for one cycle with ``i_drain_slice`` set to the
       old slice
     - Every source queues one TOKEN_DRAIN flit for that slice, behind every
       flit it had accepted before the pulse cycle (one exception below)
   * - 3
     - Wait for the ``o_drain_sent`` pulse
     - ``o_drain_sent`` pulses for one cycle once every source's drain token
       has been granted, one cycle after the last token is on the slice lanes
   * - 4
     - Wait for the old slice to report that the buckets are drained, then
       write the new slice into ``i_bucket_slice[b]``
     - Held flits stay in the hold queues
   * - 5
     - Pulse ``i_release`` for one cycle, in the same cycle as the table write
       or later, and clear ``i_hold_mask[b]`` in the cycle of the pulse or
       later
     - Every held flit is routed with the table of the cycle in which it
       leaves its hold queue
   * - 6
     - Keep ``i_bucket_slice[b]`` unchanged until ``o_hold_empty`` is high
     - ``o_hold_empty`` is high when no source holds a flit in its hold queue
       or route stage

The drain token of a source has ``kind`` = XREQ_TOKEN, ``token`` =
TOKEN_DRAIN, ``src`` of the source, ``part`` as it was in the cycle of the
``i_drain_req`` pulse, ``scope`` = GPU and all other fields zero. It needs a
credit of its partition at the drain slice like any other flit. The partition
is taken from a register so that no path runs from ``i_sm_part`` or
``i_host_part`` through the slice arbiters and back into the input stages in
one cycle. The partition of a source must therefore not change while its drain
is pending. The commit sequence keeps this rule, because it changes partitions
only before the drain starts or after every drain token has been taken. Flits accepted in the cycle of the ``i_drain_req`` pulse or later
follow the drain token. Because the hold is in force before the token is
queued, no flit of a held bucket reaches the old slice after the drain token
of its source.

After the release pulse, each source first sends every flit of its hold queue
and accepts nothing new into its route stage until the hold queue is empty, so
later flits of the released buckets follow the held ones. A flit that was
already on its way to the hold queue at the pulse is released with the others.
A bucket that stays in ``i_hold_mask`` after the pulse is held again from then
on.

A hold queue takes at most 8 flits. When it is full and the route stage holds
another held flit, that source stalls until the release. If a drain is pending
at that source, its drain token is then sent from beside the route stage,
ahead of the stalled flits. This avoids a deadlock, because the release that
would unblock the source waits for the drain. The token is requested from the
second cycle of the stall, or from the cycle after the ``i_drain_req`` pulse
if the stall began earlier. The flits that the token passes in this case are
all either held or accepted after the hold began, so none of them is a flit of
a held bucket bound for the drain slice. Flits of other buckets for the drain
slice that were accepted before the pulse can then follow the token. This is the only case in which a drain token does not
follow every earlier flit of its source to the drain slice.

The following uses are not allowed and are flagged by assertions where they
can be seen at the crossbar.

* A second ``i_drain_req`` before ``o_drain_sent`` of the first.
* A change of a source's partition while its drain token is pending.
* An ``i_drain_slice`` or bucket table entry at or above NUM_SLICE.

A release pulse while a drain is pending is not allowed either. The crossbar
then releases held flits ahead of the drain token.

7. Response network
===================

7.1 Slice buffers
-----------------

Each slice has one response buffer of 64 entries shared by all destination
ports. A flit is accepted when ``i_rsp_valid`` and ``o_rsp_ready`` are both
high. ``o_rsp_ready`` is a register ANDed with ``i_rst_n``. It is low while
the buffer is full, in every cycle of reset and in the first cycle after
reset.

The buffer is organized as one linked list per destination port (per
destination linked lists, not fixed segments). A free list hands out entries,
a link array in flops chains each list, and each list has a head, a tail and
a count. The payload is written into two copies of the buffer RAM, so two
flits for different destination ports can be read in one cycle.

7.2 Allocator
-------------

A three-stage separable round-robin allocator matches slices to destination
ports every cycle. It runs as a pipeline, so a new match starts every cycle.

.. list-table:: Allocator stages
   :header-rows: 1

   * - Stage
     - Work
   * - Request
     - A slice requests a port when its list for that port holds a flit not
       yet accepted. A list holding one such flit does not request while a
       grant for it waits in the accept stage. A port takes part only while it
       has a free entry in its destination buffer.
   * - Grant
     - Each port grants one requesting slice, round-robin, and reserves a
       destination buffer entry
   * - Accept
     - Each slice accepts up to two grants, one scanning upward from its accept
       pointer and one scanning downward from just below it. A refused grant
       returns its reservation.

The grant and accept pointers are kept in two banks that are used on
alternate cycles. A grant pointer moves past a slice only when that slice
accepted the grant, and an accept pointer moves past the port it accepted
first. Because the accept result of a bank is known before that bank grants
again, each bank keeps the pointer rule of a single-cycle allocator.

A flit for a busy port never blocks flits for other ports, since each port has
its own list and its own buffer reservation. Each port receives at most one
flit per cycle.

7.3 Destination ports
---------------------

After acceptance the slice reads the head of the list, and the flit moves to
the destination buffer of its port two cycles later. The destination buffer
holds 8 flits and presents its oldest on ``o_dst_valid``. ``o_dst_flit`` is
stable while ``o_dst_valid`` is high and ``i_dst_ready`` is low.

A port that keeps ``i_dst_ready`` low stops being granted once its 8 buffer
entries are reserved. Its flits then collect in the slice buffers, where they
take entries that other ports could use. A destination must therefore hold
``i_dst_ready`` low only briefly.

8. Latency and throughput
=========================

The table gives the latencies through an idle crossbar, in cycles from the
cycle in which the valid input is high.

.. list-table:: Latency
   :header-rows: 1

   * - Path
     - Cycles
   * - ``i_src_valid`` to ``o_slice_valid``
     - 3
   * - ``i_src_valid`` to ``o_src_credit``
     - 3
   * - ``i_rsp_valid`` to ``o_dst_valid``
     - 6

Every request flit leaves its input at up to one flit per cycle, and each
slice takes up to two flits per cycle. Each slice buffer takes one response
per cycle and sends up to two per cycle, and each port receives one per cycle.

Throughput was measured in a bring-up testbench of the crossbar alone with 16
SMs and 16 slices. Each SM keeps 32 line loads outstanding to random lines.
Each slice model takes one request per cycle, round-robin over partitions, and
presents four DATA flits to the requesting SM 20 cycles later, stopping while
24 or more flits wait to be presented. Every SM port is always ready. The
delivered fraction is counted over 20,000 cycles after 2,000 cycles of warm-up.

.. list-table:: Measured response throughput, fraction of 16 x 32 B/clk
   :header-rows: 1

   * - Configuration
     - Seed 2
     - Seed 11
     - Seed 12
   * - 64-entry slice buffer, two read lanes (as built)
     - 0.918
     - 0.926
     - 0.935
   * - 32-entry slice buffer, two read lanes
     - 0.858
     - 0.861
     - 0.872
   * - 64-entry slice buffer, one read lane
     - 0.703
     - 0.714
     - 0.709

With one read lane per slice, a slice that receives several grants in one
cycle can take only one, and the measured fraction stays near 0.71. The second
read lane and the 64-entry buffer give the margin over the 85% target.
The target itself is specified at the SM ports of the whole block and must be
measured there. Those runs were not made with this crossbar.

9. Reset
========

``i_rst_n`` resets every counter, pointer, valid bit and credit. After reset
each source holds 8 credits, each slice partition has 16 credits, every
destination buffer is empty and all hold queues are empty. Queue contents are
not reset. ``o_src_credit`` and ``o_rsp_ready`` are ANDed with ``i_rst_n``, so
they are low in every cycle of reset, and ``o_rsp_ready`` is also low in the
first cycle after reset. From the second cycle of reset on, ``o_slice_valid``,
``o_dst_valid`` and ``o_drain_sent`` are low and ``o_hold_empty`` is high. A
request flit may be sent in the first cycle after reset, and a response flit
from the second.

10. Assertions
==============

Each module ends with concurrent assertions under ``ifndef SYNTHESIS``.
They are disabled while ``i_rst_n`` is low. Those that look back a cycle
(``$past``, ``$stable`` or ``|=>``) are also disabled in the first cycle after
reset, because the sampled history then still holds the state from before the
reset. The table lists what they check.

.. list-table:: Assertions
   :header-rows: 1

   * - Module
     - Checks
   * - ``pbl_xbar_in``
     - FIFO room for every arriving flit, a free payload slot, no hold queue
       overflow, slots conserved, grants only to requests, a slice for every
       routed flit, one drain at a time, a partition held while a drain is
       pending, a registered hold stall that still holds, and a
       sequence-number check of per-slice order
   * - ``pbl_xbar_out``
     - Partition credits never negative or above 16, distinct lanes, grants
       only to requests and equal to the sources on the lanes
   * - ``pbl_xbar_voq``
     - Counts never negative, entries conserved, dequeues only from non-empty
       lists, distinct accepted ports, and a sequence-number check of order
       per destination
   * - ``pbl_xbar_alloc``
     - One grant per port per cycle, destination credits never negative or
       above 8, at most two distinct accepts per slice, accepts only of grants
       for queued flits
   * - ``pbl_xbar_dst``
     - No buffer overflow, output held stable under back-pressure
   * - ``pbl_xbar``
     - One flit per destination per cycle, response destinations in range,
       table entries in range, ``o_drain_sent`` only after a request
