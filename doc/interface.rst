Butterbur-MIMO interface specification
======================================

Butterbur-MIMO detects the received vectors of Wi-Fi 7 uplink packets with up
to four spatial streams and four or eight receive antennas. For each packet it takes
the channel estimates, computes a sorted QR decomposition per subcarrier and
stores it, then runs a K-best tree search (K = 16) on every received vector of
the packet and emits 8-bit max-log LLRs. The QR is zero-forcing or
MMSE-regularized, chosen per packet. Everything runs on one clock. Every
vector leaves exactly L = 136 cycles after it entered, whatever the channel,
the noise, the modulation, the stream count, the antenna count or the norm.

This document is what the ports and registers show. It is complete enough to
write the reference model and the testbench from it.

Clock and reset
---------------

There is one clock, ``clk``, with a target of 480 MHz, and one reset,
``rst_n``, active low and asynchronous. Assertion takes effect at once and
lowers every ``TREADY``, ``PREADY``, ``m_axis_llr_tvalid`` and ``irq`` within
the cycle. Release is asynchronous and passes a two-flop synchronizer: if
``rst_n`` is high at rising edge E0, the block leaves reset at edge E1. The
cycle between E1 and E2 is the first cycle after reset. A transfer offered in
that cycle is accepted at E2 if the port is ready.

While in reset, every ``TREADY`` and ``PREADY`` is low, ``m_axis_llr_tvalid``
and ``irq`` are low, and no port accepts a transfer. The three stream inputs
and the APB port are ready in the first cycle after reset.

A neighbour that is not reset with the block (a source, the decoder or the
APB host) sees those outputs fall in the cycle of the assertion. Whenever one
runs on, ``rst_n`` must therefore be asserted in step with ``clk``, meeting
the input delays of the other input ports, so that both sides agree on every
transfer at the edge. A block whose neighbours are reset with it may assert
``rst_n`` at any time.

Reset returns every queue, bank, packet context, counter, status bit and
register to its reset value. The time base restarts at zero. RAM contents are
never trusted after reset: nothing read from a RAM is used before the block
has written it again. Upstream sources need not be reset with the block,
because framing is taken from TUSER (see Framing).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 10 8 54

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``paddr``
     - in
     - 12
     - APB4 byte address, bits 1:0 ignored
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4
   * - ``pwdata``
     - in
     - 32
     - APB4
   * - ``pstrb``
     - in
     - 4
     - APB4, ignored (full-word writes)
   * - ``pprot``
     - in
     - 3
     - APB4, ignored
   * - ``prdata``
     - out
     - 32
     - APB4
   * - ``pready``
     - out
     - 1
     - high whenever the block is out of reset
   * - ``pslverr``
     - out
     - 1
     - high for an access to an unmapped address
   * - ``irq``
     - out
     - 1
     - level interrupt
   * - ``s_axis_chan_*``
     - in
     - 128
     - channel estimates, TUSER 23 bits, TLAST
   * - ``s_axis_rx_*``
     - in
     - 256
     - received vectors, TUSER 33 bits, TLAST
   * - ``s_axis_prior_*``
     - in
     - 384
     - a-priori LLRs in the slot layout of the output (see Output), TUSER
       32 bits, TLAST ignored
   * - ``m_axis_llr_*``
     - out
     - 384
     - LLRs, TUSER 104 bits, TLAST

Each AXI4-Stream port has ``tvalid``, ``tready``, ``tdata``, ``tuser`` and
``tlast``. A transfer happens at a rising edge where both ``tvalid`` and
``tready`` are high. The block never lowers ``m_axis_llr_tvalid`` or changes
its TDATA, TUSER or TLAST before the beat is accepted.

Input slices
~~~~~~~~~~~~

Every stream input enters through a register slice of two entries. No
combinational path runs from an input port to an output port, except from
the assertion of ``rst_n`` (see Clock and reset). ``TREADY`` of an input is
high whenever its slice holds fewer than two beats. A beat accepted at rising
edge t can take part in the join (see A-priori input) at edge t + 1 at the
earliest. The slices keep the order of each input.

A vector is *joined* at the edge at which it leaves its slice. Its *input
cycle* is the edge before that. For a vector that does not wait at the join,
behind an earlier vector or for its descriptor or a-priori beat, the input
cycle is the edge of its port transfer. Latency and timestamps count from the
input cycle. Every event of a vector (NOT_READY, INDEX_ERROR, APRIORI_ERROR)
is raised at the edge at which it is joined.

Complex samples
~~~~~~~~~~~~~~~

A ``s_axis_rx`` beat holds eight complex entries, entry i (receive antenna
i) in bits ``32i+31:32i``, with the real part in the low 16 bits and the
imaginary part in the high 16 bits. Each part is a signed 16-bit integer. In
a packet with four receive antennas, entries 4 to 7 are ignored, whatever
they hold. A ``s_axis_chan`` beat holds four complex entries in the same
layout, those of receive antennas 4g to 4g + 3 for antenna group g (see
Channel input). The channel estimates and the received vectors must use the
same amplitude scale.

TUSER fields
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Bits
     - Field
   * - ``s_axis_chan_tuser``
     - 11:0
     - subcarrier index
   * -
     - 13:12
     - column index j, the stream whose column of H this beat holds
   * -
     - 21:14
     - packet id
   * -
     - 22
     - antenna group g: 0 for antennas 0 to 3, 1 for antennas 4 to 7
   * - ``s_axis_rx_tuser``
     - 11:0
     - subcarrier index
   * -
     - 23:12
     - symbol number
   * -
     - 31:24
     - packet id
   * -
     - 32
     - a-priori flag: a beat on ``s_axis_prior`` belongs to this vector
   * - ``s_axis_prior_tuser``
     - 11:0
     - subcarrier index of the vector the beat belongs to
   * -
     - 23:12
     - symbol number of that vector
   * -
     - 31:24
     - packet id of that vector
   * - ``m_axis_llr_tuser``
     - 11:0
     - subcarrier index
   * -
     - 23:12
     - symbol number
   * -
     - 31:24
     - packet id
   * -
     - 32
     - marker: this beat is an overrun marker
   * -
     - 33
     - not ready: the packet's channel was not available, LLRs are zero
   * -
     - 34
     - index error: subcarrier index not below N_sc, LLRs are zero
   * -
     - 35
     - a-priori error: the vector was flagged but got no matching a-priori
       beat, its a-priori LLRs were taken as zero
   * -
     - 36
     - a-priori used: the vector was joined with an a-priori beat
   * -
     - 39:37
     - zero
   * -
     - 103:40
     - timestamp

Packets and descriptors
-----------------------

The host describes each packet with a descriptor, which it writes into the
staging registers and pushes into a four-entry queue.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - packet id
     - 8
     - matched against TUSER of the channel, data and a-priori inputs
   * - N_sc
     - 13
     - subcarriers, 1 to 4096
   * - N_sym
     - 16
     - symbols delivered for the packet, 1 or more, repeated passes of
       iterative detection included
   * - N_s
     - 3
     - streams, 1 to 4
   * - N_rx
     - 4
     - receive antennas, 4 or 8
   * - QR mode
     - 1
     - 0 zero-forcing sorted QR, 1 MMSE-regularized sorted QR (see CORDIC
       QR)
   * - modulation of stream j
     - 3 each
     - 0 QPSK, 1 16-QAM, 2 64-QAM, 3 256-QAM, 4 1024-QAM, 5 4096-QAM
   * - g
     - 16
     - mantissa of the noise scale 1/sigma, unsigned with 8 fraction bits
       (UQ8.8)
   * - g exponent
     - 3
     - the noise scale is g * 2^e, e = 0 to 7
   * - deadline
     - 64
     - time base value by which the packet's channel must be ready

A push with N_sc of 0 or over 4096, N_sym of 0, N_s of 0 or over 4, N_rx
other than 4 or 8, or a modulation code over 5 for any of the N_s streams is
ignored and raises DESC_INVALID. A descriptor leaves the queue when both its
channel side and its data side are done with it (see Data input), or when a
push evicts it.

Packets are strictly ordered. The channel input and the data input each walk
the queue in push order, each with its own position. A packet id must not be
used again while beats of its earlier packet can still arrive on any input,
also across a reset of the block, because nothing else tells the two packets
apart.

A valid push that finds four descriptors in the queue evicts the oldest stale
descriptor, if there is one. A descriptor is *stale* when no bank is held for
it (its channel has not claimed one, or the bank was released), its data is
not open, no opening vector that matches it waits at the data join, and it
can no longer be detected, which is the case when any of these holds:

* its data is finished, through its N_sym TLASTs or without data because an
  opening vector skipped it,
* its channel was skipped by the channel side, dropped (CHANNEL_DROP) or
  given up to a later packet (see Channel input), or
* DEADLINE_MISS was raised for it before its channel started. Its channel
  has started once a start beat that matches it is held at the head of the
  channel input slice, whatever it waits for (a bank, the enable or the QR).

The evicted descriptor leaves the queue at the push's edge, and the eviction
raises one PACKET_SKIPPED for it, besides any that a skip of its channel or
data side raises. Any of its own events not yet raised still follow, as
for any descriptor that has left the queue. The push is taken and raises no
QUEUE_OVERFLOW.

Staleness is judged with the channel and data events of the push's own edge
applied, so a start beat that takes the descriptor at that edge keeps it and
a finish at that edge counts. A descriptor that both sides are done with at
that edge leaves anyway and is not evicted. With no stale descriptor the push
is ignored and raises QUEUE_OVERFLOW, so a host that finds the queue full for
long can push the next descriptor to make room. An invalid push never evicts, and one that finds the
queue full raises both DESC_INVALID and QUEUE_OVERFLOW. Beats that come later
for an evicted descriptor are framed as if it had never been pushed.

A queue that holds only two descriptors (the reduced build) can be full of
the two packets that hold the banks. If both banks are READY, the data side
has reached neither packet and the earlier one is overdue (see Channel
input), a valid push that finds no stale descriptor evicts the earlier,
overdue packet instead, with the same events, and its bank returns to FREE
at the second edge after the push's edge. The later packet keeps its bank
and is detected if its data comes. If the earlier packet's data comes after
all, its beats are framed as for any evicted descriptor. In a queue
of four descriptors at most two hold a bank, so this never happens in the
product.

For example, the queue holds 4x1 descriptors 0xD0 to 0xD3, whose data has
come and was detected as not ready and whose channels never came. A push of
0xDF evicts 0xD0 (PACKET_SKIPPED 0xD0) and queues 0xDF. The start beat of
channel 0xDF skips 0xD1 to 0xD3 (PACKET_SKIPPED each), which leave because
their data is finished, and claims a bank, and the data of 0xDF is detected.

Channel input
~~~~~~~~~~~~~

A column of H for one subcarrier, the N_rx receive-antenna entries of stream
j, is sent as N_rx / 4 beats of ``s_axis_chan``: with N_rx = 4 one beat of
antenna group 0, with N_rx = 8 a beat of group 0 (antennas 0 to 3) followed
by a beat of group 1 (antennas 4 to 7). A packet sends the columns 0 to
N_s - 1 of each subcarrier, subcarriers in ascending order from 0, so
N_s x N_sc x N_rx / 4 beats in all, with TLAST on the last. Beat n of a
packet (from 0) therefore has antenna group n mod 2 with N_rx = 8, and group
0 with N_rx = 4.

A beat with subcarrier 0, column 0 and antenna group 0 starts a packet when
no channel packet is open. Its packet id is compared with the descriptors the
channel side has not yet reached, in queue order:

* The first descriptor with that id is taken. Descriptors ahead of it are
  skipped by the channel side (PACKET_SKIPPED each): their channel never
  arrives, so their vectors will be not ready.
* If the taken descriptor's data is already finished, the channel is dropped
  to TLAST without claiming a bank (CHANNEL_DROP). Its beats raise no
  FRAMING_DROP.
* Otherwise the packet claims a FREE bank, and the shadowed settings are copied
  into the bank's packet context in that cycle. Bank 0 is claimed if it is
  FREE, bank 1 otherwise. If no bank is FREE, the start beat waits with
  TREADY low, and it may take a bank from a packet whose data has not come
  (see below).
* If no descriptor ahead of the channel side has that id, the beats are
  dropped up to TLAST (FRAMING_DROP for each beat). If the channel side has no
  descriptor ahead of it at all, the start beat waits with TREADY low.

The two banks hold the channels of at most two packets ahead of the data side.
The data side has *reached* a descriptor once a vector of it has been joined,
once an opening vector has skipped it, or while an opening vector that
matches it or a later descriptor waits at the data join. The data input is
*idle* in a cycle in which its slice holds no vector and no data packet is
open. The earlier of two packets that hold the banks is *overdue* once its
bank has been READY for 2 N_sc + 256 cycles (N_sc its own) in which the data
input was idle, with its data not reached: if cycle r is the first in which
its bank is READY and the data input stays idle, from edge r + 2 N_sc + 256
on, and each cycle from r on in which the data input is not idle puts that
edge one later. Once overdue, a packet stays overdue while its bank is
READY. A source that keeps to the QR bound sends its first vector long
before that, also when its vectors queue behind the late data of a packet
ahead of it. A start
beat that waits for a bank, with the enable high, while both banks are READY
for two queued packets that the data side has reached neither of and the
earlier of which is overdue, takes the bank of the earlier, overdue packet.
At the first edge at which the start beat waits so, the earlier packet's
channel is given up (PACKET_SKIPPED), its bank returns to FREE at the second
edge after, and the start beat claims it at the edge after that. If the
start beat's own data is finished before then, its channel is dropped as
above (CHANNEL_DROP) instead. The later packet keeps its bank, because it
may have become READY only in that cycle, with its data still on time. A
bank that is still FILL is never taken, and a start
beat that waits while the data side has reached a packet that holds a bank
(its data is open, or finished with the bank not yet FREE) waits for that
bank.

The descriptor whose channel was given up stays in the queue as one whose
channel was dropped, so its vectors are not ready if they come. It is stale
from the edge at which its bank returns to FREE, and it leaves the queue at
the later of that edge and the edge at which its data is finished. Only a
packet whose data is overdue loses its channel. A source whose data comes
later than that loses that packet, also if the data comes after all, and a
packet behind it whose channel and data come in time is detected.

For example, 4x1 packets A and B (N_sc = 2) hold both banks, READY for 300
cycles with the data input idle, and their data never comes. A is overdue. The host pushes N, and N's
start beat is at the head of the channel input slice in the cycle before
edge t, waiting for a bank. At edge t A's channel is given up, its bank is
FREE at t + 2 and N claims it at t + 3. N's opening vector later skips A and
B (PACKET_SKIPPED each, so two for A), B's bank returns to FREE, and N is
detected. Had B's data come before B was overdue, B would have been
detected too.

A beat of group 1 never starts a packet, so after a reset the second half of
a column is not taken as a start. While no channel packet is open, every beat
that does not start one is dropped and counted (FRAMING_DROP). Within an open packet, beats are placed by count,
and the subcarrier and column fields of beats after the first are not checked.
The antenna group of every beat is checked against its count.

The sorted QR accepts one matrix every second cycle, at every antenna count.
The beat that completes a subcarrier (its last beat of column N_s - 1) leaves
the input slice at least two edges after the previous such beat, and the QR
takes the matrix at the next edge. No other beat waits for the QR. With
N_rx = 4 and N_s = 1 the channel input is therefore held off to one beat
every second cycle, and an 8-antenna packet, which sends at least two beats a
matrix, is never held off by the QR. The input slice and a one-beat buffer in front of
the QR let the first three beats of a burst pass the port in consecutive
cycles.

The QR writes a subcarrier's row 180 cycles after it takes the matrix, which
is two edges after the port transfer of the matrix's last beat when that beat
is not held. If the QR took the packet's last kept matrix at edge a, the bank
is READY from cycle a + 182, both for the check at the join and for
DEADLINE_MISS. The last QR row of a packet is written within 2 N_sc + 200
cycles of its last channel beat. A beat that passes the port while the
packet's start beat still waits for a bank stays in the input slice, and its
time counts from the cycle before it leaves the slice. For example, both
beats of an 8x1 packet of one subcarrier can pass the port while both banks
are held, and the bound then starts when the packet has claimed its bank.

Length errors raise CHANNEL_LENGTH. With N = N_s x N_sc x N_rx / 4, the
last beat of a packet is beat N - 1, counting from 0 as above:

* TLAST before beat N - 1: the partial subcarrier is discarded, the complete
  subcarriers are kept, and vectors of the missing subcarriers are not ready.
* No TLAST on beat N - 1: the bank becomes READY as usual, and the following
  beats are dropped up to and including TLAST.
* A beat whose antenna group differs from the one its count gives (for
  example a source that sends 4-antenna beats to an 8-antenna descriptor):
  the early-TLAST outcome at that beat. The beat and the partial subcarrier
  it belongs to are discarded, the complete subcarriers are kept, vectors of
  the missing subcarriers are not ready, and the beats after it are dropped
  up to and including TLAST (the beat itself, if it carries TLAST). A
  mismatch raises CHANNEL_LENGTH once, also on beat N - 1 without TLAST.

After an early TLAST or a group mismatch at edge e (the edge at which that
beat leaves the slice), the bank is READY from the later of cycle a + 182 and
cycle e + 2, or from cycle e + 2 if no subcarrier is kept. Beats dropped after
a length error or a group mismatch raise no FRAMING_DROP.

For example, an 8x2 packet whose source sends only group-0 beats keeps no
subcarrier: beat 1 (column 0 of subcarrier 0, expected group 1) carries group
0, so CHANNEL_LENGTH is raised there, beat 0 is discarded with it, and every
vector of the packet is not ready.

Data input
~~~~~~~~~~

A beat of ``s_axis_rx`` is one received vector y, in ascending subcarrier order
within a symbol, TLAST on the last vector of each symbol. The data side works
on one packet at a time, in queue order.

While no data packet is open, vectors are dropped and counted (FRAMING_DROP)
until one with symbol 0 and subcarrier 0. Its packet id is compared with the
descriptors the data side has not reached, in queue order. The first match
opens the packet, and descriptors ahead of it are finished without data
(PACKET_SKIPPED each). With no match the vector is dropped (FRAMING_DROP). If
the data side has no descriptor ahead of it, the opening vector waits with
TREADY low. Within an open packet, symbols are delimited by TLAST, and the
packet is finished after N_sym TLASTs. TUSER symbol and packet id are carried
to the output but not checked after the opening vector.

Each vector is checked when it is joined:

* subcarrier index not below N_sc: zero LLRs, index error flag, INDEX_ERROR;
* the packet's bank is not READY (a row written before that does not count),
  its channel was skipped or dropped, or its row for this subcarrier is
  missing after an early TLAST: zero LLRs, not-ready flag, NOT_READY.

Both still leave at latency L, in order. The two checks are independent. A
vector whose index is not below N_sc, in a packet whose bank is not READY,
carries both flags and raises both INDEX_ERROR and NOT_READY. In a packet
whose bank is READY it carries the index error alone.

A packet's bank returns to FREE, and its descriptor leaves the queue, at the
latest of these edges: the fourth edge after the join of the packet's last
vector, the second edge after the join of an opening vector that skips the
descriptor, and the edge that ends the bank's first cycle as READY (edge
a + 182, see Channel input). A bank whose channel was given up returns to
FREE as described under Channel input. For example, take a full queue whose other
descriptors are not stale and a packet whose rows were written long ago and
whose last vector is joined at edge J. A QUEUE_STATUS read set up in cycle
J + 4 still shows four descriptors and one set up in cycle J + 5 shows three.
A push whose access cycle ends at edge J + 4 is refused, and a channel start
beat that waits for a bank claims this one at edge J + 5.

A descriptor whose channel was skipped or dropped leaves the queue at the
edge at which its data is finished, which is the join of its last vector or
the join of the opening vector that skips it. If its data was finished
first, it leaves at the edge at which the channel side skips it or drops its
channel. A stale descriptor leaves earlier if a push evicts it (see Packets
and descriptors). A DEADLINE_MISS or PACKET_SKIPPED of the descriptor that
has not yet taken effect does not keep it in the queue (see Time base and
events).

A-priori input
~~~~~~~~~~~~~~

A vector whose a-priori flag is set is joined with one ``s_axis_prior`` beat.
The beat carries the packet id, symbol number and subcarrier index of its
vector. The join compares the beat at the head of the a-priori input with the
flagged vector that waits at the join. The vector's packet is the open data
packet, or for an opening vector the packet id in its own TUSER. A beat of
the vector's packet is compared in the order (symbol, subcarrier), with the
symbol difference taken modulo 4096 as a signed 12-bit number. A beat of
another packet counts as newer than the vector if that packet's descriptor is
in the queue and not yet reached by the data side (a later packet), and as
older otherwise (a finished or unknown packet). The descriptors that an
opening vector skips are finished at that vector's join, so a beat of one of
them is dropped there as older:

* equal: both are accepted in the same cycle, which is the vector's input
  beat, and the vector's a-priori used flag is set;
* beat older than the vector: the beat is dropped alone (APRIORI_ERROR), and
  the vector keeps waiting;
* beat newer than the vector: the vector is accepted alone with zero a-priori
  LLRs and the a-priori error flag (APRIORI_ERROR), and the beat is held for a
  later vector.

A vector without the flag never waits for the a-priori input. Beats on
``s_axis_prior`` are held until a flagged vector meets them, also while no
data packet is open. For example, a late beat of packet A that arrives after
A has finished is dropped when the first flagged vector of the next packet B
meets it, and it never joins a vector of B, so the vectors of B are joined
with the beats of B. The same holds after a reset while the decoder is still
sending.

While no a-priori beat is at the join, a flagged vector waits, for at most
PRIOR_WAIT cycles (register 0x00C, W below). The wait is counted in the
edges at which the vector is at the join and no a-priori beat is, also while
the vector is held for another reason (an opening vector waiting for its
descriptor, or enable low). A count that reaches W while the vector is held
stays there. When the vector can be joined, a beat at the join is compared
by the ordering rule, and with none the vector is joined alone. Edges at
which an older beat is dropped are not counted, and the count starts again
for every vector. At the edge where the count would exceed W, the vector is
joined alone with zero a-priori LLRs, the a-priori error flag and
APRIORI_ERROR. A beat that comes later follows the ordering rule above, so
the beat that was waited for is dropped as older than the next vector.

With both slices empty and the join free, a flagged vector accepted at edge t
is therefore joined with an a-priori beat accepted by edge t + W, and is
joined alone at edge t + W + 1 if none came. W = 0 means a flagged vector
never waits for a beat that is not there. Every value of W is a finite wait.

Framing example
~~~~~~~~~~~~~~~

The block is reset while packet 5's data and packet 6's channel are under
way, and the sources are not. The rest of channel 6 has no start beat, so it
is dropped. The host pushes descriptors 6 and 7. Channel 7 starts with id 7,
so the channel side skips descriptor 6 and claims a bank for 7. Data 6 opens
descriptor 6 and is detected as not ready. Data 7 then opens descriptor 7 and
is detected with channel 7.

Output
------

A data beat carries 48 LLRs of 8 bits each. Slot s sits in TDATA bits
``8s+7:8s``. Stream u, in user order (the column index of the channel input),
owns slots 12u to 12u+11 at every modulation, and its bit b (b = 0 to 2m-1
for a 2^(2m)-QAM stream) is in slot 12u + b. Unused slots, and every slot of
a stream u >= N_s, are zero. An ``s_axis_prior`` beat has the same layout,
and its slots that no bit of a present stream owns are ignored.

An LLR is a two's-complement number from -127 to +127. A positive LLR favours
bit value 0. One LLR unit is 2^-llr_shift of the metric unit below; with the
reset settings an LLR step is a quarter of a natural-log unit.

Bit labels per axis follow 802.11. For 2^(2m)-QAM the first m bits b0..b(m-1)
label the in-phase value and the next m bits the quadrature value. On one axis
the points are the odd integers s from -(2^m - 1) to 2^m - 1. With index
p = (s + 2^m - 1) / 2, the label is the Gray code p XOR (p >> 1), and its most
significant of the m bits is the first bit. For 16-QAM, I bits b0 b1 are 00,
01, 11, 10 for s = -3, -1, +1, +3. 4096-QAM has m = 6: its I bits b0..b5 are
000000 for s = -63, 000001 for s = -61 and 100000 for s = +63.

TUSER gives the vector's subcarrier, symbol, packet id, flags, and the
timestamp: the value of the time base in the vector's input cycle (see Input
slices), which is the cycle of its port transfer unless it waited at the join.
TLAST copies the input TLAST of the vector.

The timestamp is formed when the vector is written into the output buffer,
134 cycles after its input cycle, as the time base value in that cycle minus
134. Without a time base load in between this is the time base of the input
cycle. A vector in flight while the time base is loaded carries a timestamp in
the loaded count: with a load to value V taking effect in cycle c, a vector
whose input cycle is t < c and whose buffer write cycle t + 134 is at or after
c is stamped V + (t + 134 - c) - 134.

Latency
~~~~~~~

A vector whose input cycle is edge t appears on ``m_axis_llr`` with TVALID
high in the cycle that ends at edge t + L, with L = 136, when the output buffer
is empty in that cycle. Otherwise it waits in the buffer, and a beat that
waits in the buffer is presented in the cycle after the beat ahead of it is
accepted. For a vector that did not wait at the join, t is the edge of its
port transfer. This holds for every vector, including not-ready and
index-error vectors. Vectors leave in input order.

Skid buffer and overrun
~~~~~~~~~~~~~~~~~~~~~~~

The output has a buffer of 65 slots. A data beat is written only if at least
two slots are free, so 64 data beats fit and one slot is always left for a
marker. At the full input rate the buffer drains only when the input has gaps,
so the 64 cycles of TREADY low that it absorbs are counted since it was last
empty.

The vector of input cycle t is kept or dropped in cycle t + L. Every beat
held in that cycle counts, the presented one included, less one accepted at
edge t + L, and the vector is dropped if fewer than two of the 65 slots are
free. Every later vector of its symbol is dropped too. The symbol is
then affected. At the affected symbol's TLAST vector (dropped too) a marker
is due:

* If the newest entry of the buffer is a marker and it is not the beat
  presented on ``m_axis_llr`` in that cycle, that marker is extended. Its
  last packet and symbol become this symbol's, and its count grows by this
  symbol's dropped vectors.
* Otherwise a new marker is written into a free slot. There always is one,
  because a data write leaves at least one free, and a marker is only written
  when the newest entry is data or the newest marker is being presented.

A new marker takes its slot in cycle t + L of the TLAST vector that closes it,
and it is presented at the later of cycle t + L + 1 and the cycle after the
beat ahead of it is accepted.

A marker beat has TLAST high, the marker flag, subcarrier 0, the last
affected packet id and symbol in TUSER, TUSER bits 39:33 zero, and as timestamp that of the TLAST
vector that closed it (of the last one, if extended), formed as for a data
beat. Its TDATA is:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0
     - number of vectors dropped (all affected symbols), saturating at
       2^32 - 1
   * - 39:32
     - first affected packet id
   * - 51:40
     - first affected symbol
   * - 63:56
     - last affected packet id
   * - 79:68
     - last affected symbol
   * - others
     - zero

Every accepted vector therefore leaves exactly once, in order, or is counted
by exactly one marker. Drops never slow the input. OVERRUN counts dropped
vectors.

Detection settings
~~~~~~~~~~~~~~~~~~

The shadowed settings (norm, LLR mode, LLR shift, clip, a-priori scale) are
copied into a packet's context in the cycle its channel start beat claims a
bank, so the packet uses exactly the settings present then. A write to
SETTINGS in the same cycle as the copy is not seen by that packet. A packet
whose channel never arrived (its vectors are not ready) outputs zero LLRs, so
its settings do not matter.

Arithmetic
----------

This section fixes every operation that decides an output bit. round(x, n)
is ``(x + 2^(n-1)) >> n`` with an arithmetic (flooring) shift. sat_w(x)
clamps to the signed w-bit range, usat_w(x) to 0 .. 2^w - 1.

Scaling
~~~~~~~

For user column j with modulation code m_j::

    gc_j  = (g * NORM[m_j] + 2^(15 - s_j)) >> (16 - s_j)  unsigned 16 bits
    a_ij  = sat20(round(h_ij * gc_j, 13 + s_j - e))       per real part, 10 fraction bits

with g the descriptor's mantissa and e its exponent. NORM is 46341, 20724,
10112, 5026, 2510 and 1254 for QPSK, 16, 64, 256, 1024 and 4096-QAM
(round(2^16 / sqrt(Es))). The column is thereby in noise-normalized units with
odd-integer constellation points. s_j is 5 for 4096-QAM and 0 otherwise, so
gc_j keeps five more bits where NORM is small (it stays below 2^16). The
exponent and s_j only move the rounding point, so no product is wider than
16 x 16 bits.

Column order
~~~~~~~~~~~~

For each present column j < N_s, ``norm_j`` is the exact sum of the squares of
the 16 real parts of column j of a (the entries of absent antennas i >= N_rx
are zero), an integer with 20 fraction bits. The sort key is
``key_j = norm_j`` in zero-forcing mode and ``key_j = norm_j + D2[m_j]`` in
MMSE mode, where D2 is the regularization d^2 of the stream's modulation at
the norm's scale (see CORDIC QR). The present columns are sorted by
ascending key, lower j first on a tie. ``perm[k]`` is the user column at
sorted position k. For k >= N_s, ``perm[k] = k``. Sorted position N_s - 1
(largest norm) is detected first, at the top of the tree.

CORDIC QR
~~~~~~~~~

The working matrix W has 12 rows, one per receive antenna of the product
and one per stream, and 12 complex columns of 28-bit signed integers (four
for R and eight for Q^H). It carries four guard bits below the output
words::

    W[i][k]       = a[i][perm[k]] * 2^4   i < N_rx, k < N_s      (14 fraction bits)
    W[N_rx+k][k]  = D[m_perm[k]]          k < N_s, MMSE mode only
    W[i][4+l]     = 2^20                  i = l < N_rx           (20 fraction bits)
    every other entry 0

In MMSE mode the rows N_rx to N_rx + N_s - 1 hold the regularization
D = diag(d_0 .. d_{N_s-1}) beneath the channel, in sorted column order, and
have no Q^H part. The array then decomposes [A; D] = [Q1; Q2] R, so
R^H R = A^H A + D^2, and the Q^H rows of the output are Q1^H alone. With
sigma the standard deviation of the complex noise, d is the square root of
the noise variance over the constellation's mean energy in the scaled
units, NORM[m] / 2^16, whatever g and the channel. Two integer tables fix
it, D in the working word's format and D2 at the norm's scale for the sort:

.. list-table::
   :header-rows: 1

   * - Modulation
     - D, round(NORM / 2^2)
     - D2, round(NORM^2 / 2^12)
   * - QPSK
     - 11585
     - 524289
   * - 16-QAM
     - 5181
     - 104855
   * - 64-QAM
     - 2528
     - 24964
   * - 256-QAM
     - 1257
     - 6167
   * - 1024-QAM
     - 628
     - 1538
   * - 4096-QAM
     - 314
     - 384

D2 is not D squared at the norm's scale, and both models must use the table,
because its rounding decides ties in the sort and so ``perm``, R and where
the LLRs land. For example a QPSK column and a 16-QAM column of one packet
tie in MMSE mode when the 16-QAM column's norm exceeds the QPSK column's by
exactly 419,434, and then the lower user column sorts first.

Rows i < P are present, with P = N_rx in zero-forcing mode and
P = N_rx + N_s in MMSE mode. The present rows are always rows 0 to P - 1,
and rows 0 to 3 are always present. Every phase vectoring of an absent row
and every Givens pair whose second row is absent leaves the rows it
involves unchanged, because a CORDIC vectoring of (x, 0) is not an exact
identity. The first row of a pair is always the lower one, so a pair never
has an absent first row and a present second row. The Q^H entries of absent
antennas are therefore exactly zero, and the values held in absent rows are
never seen.

A CORDIC vectoring on (x, y) with 16 iterations, and the rotation of a pair
(u, v) by the same steps, are::

    vector(x, y):
      pre = 0
      if x < 0 and y >= 0: (x, y) = (y, -x), pre = +1
      if x < 0 and y < 0:  (x, y) = (-y, x), pre = -1
      for i in 0..15:
        d[i] = (y >= 0)
        if d[i]: (x, y) = (x + (y >> i), y - (x >> i))
        else:    (x, y) = (x - (y >> i), y + (x >> i))
      return corr(x), pre, d

    rotate(u, v, pre, d):
      if pre = +1: (u, v) = (v, -u)
      if pre = -1: (u, v) = (-v, u)
      for i in 0..15:
        if d[i]: (u, v) = (u + (v >> i), v - (u >> i))
        else:    (u, v) = (u - (v >> i), v + (u >> i))
      return corr(u), corr(v)

    corr(z) = (z * 39797) >> 16

Both right-hand sides of an iteration use the values from before it. Shifts
are arithmetic. No value leaves the 28-bit range for any 20-bit input.

There are two operations on W, both at some column k:

* Phase vectoring of row i. ``vector(Re W[i][k], Im W[i][k])`` gives x and
  the steps. W[i][k] becomes (x, 0), and every W[i][j], j = k+1..11, is
  rotated as the pair (Re, Im) with the row's steps.
* Givens pair (p, q), p < q, of two rows whose entries at column k are
  real. ``vector(Re W[p][k], Re W[q][k])`` gives x and the steps. W[p][k]
  becomes (x, 0), W[q][k] becomes 0, and for every j = k+1..11 the pairs
  (Re W[p][j], Re W[q][j]) and (Im W[p][j], Im W[q][j]) are rotated with
  those steps.

The entries of a row left of the column it works on are zero, and stay
zero. Row i works on columns 0 to min(i, 3) in turn. At each column it
first takes a phase vectoring. It then waits for pairs, and as the second
row of a pair it is done with that column and moves to the next. Row k is
never a second row at column k, so it stays there and becomes row k of R.

The operations form a static schedule of 14 steps, the same for every shape
and both modes. A row takes part in at most one operation per step, so the
operations of a step can run in any order. Each step is built from the
state the previous steps left: first, for each column k, the rows at column
k that took their phase vectoring there in an earlier step and have not
been a second row there are paired in ascending row order, the first with
the second, the third with the fourth and so on, an odd last row waiting.
Then every other row that has not yet taken its phase vectoring at its
current column takes it. The result for 12 rows is:

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Step
     - Phase vectorings, column: rows
     - Givens pairs, column: (p, q)
   * - 0
     - 0: 0 1 2 3 4 5 6 7 8 9 10 11
     - none
   * - 1
     - none
     - 0: (0, 1) (2, 3) (4, 5) (6, 7) (8, 9) (10, 11)
   * - 2
     - 1: 1 3 5 7 9 11
     - 0: (0, 2) (4, 6) (8, 10)
   * - 3
     - 1: 2 6 10
     - 0: (0, 4); 1: (1, 3) (5, 7) (9, 11)
   * - 4
     - 1: 4; 2: 3 7 11
     - 0: (0, 8); 1: (1, 2) (5, 6) (9, 10)
   * - 5
     - 1: 8; 2: 2 6 10
     - 1: (1, 4) (5, 9); 2: (3, 7)
   * - 6
     - 2: 4 9; 3: 7
     - 1: (1, 5); 2: (2, 3) (6, 10)
   * - 7
     - 2: 5; 3: 3 10
     - 1: (1, 8); 2: (2, 4) (6, 9)
   * - 8
     - 2: 8; 3: 4 9
     - 2: (2, 5) (6, 11); 3: (3, 7)
   * - 9
     - 3: 5 11
     - 2: (2, 6); 3: (3, 4) (9, 10)
   * - 10
     - 3: 6
     - 2: (2, 8); 3: (3, 5) (9, 11)
   * - 11
     - 3: 8
     - 3: (3, 6)
   * - 12
     - none
     - 3: (3, 8)
   * - 13
     - none
     - 3: (3, 9)

This is 42 phase vectorings and 38 pairs. Release 3.0 finished each column
before the next and had no D rows, so a zero-forcing row of release 3.1
differs from release 3.0's in its low bits.

A zero column gives zero x for every vectoring and a fixed rotation, so Q^H
stays unitary and no angle is undefined.

The row written for the subcarrier, for k, j < N_s (all other entries zero):

* ``r_diag[k] = sat21(round(Re W[k][k], 4))``, never negative, 10 fraction
  bits. In MMSE mode a stream whose ``norm`` is exactly zero gets
  ``r_diag[k] = 0`` instead of the array's value (about d), so that
  ``zero_diag`` is the one rule for a zero stream in both modes. No other
  MMSE diagonal can be zero, because every d is at least 19 LSBs of R;
* ``r_off`` for (j, k), j < k, in the order (0,1) (0,2) (0,3) (1,2) (1,3)
  (2,3): ``sat21(round(W[j][k], 4))`` per part;
* ``qh[k][i] = sat16(round(W[k][4+i], 6))`` per part, 14 fraction bits,
  i = 0..7;
* ``perm``, the sorted modulation ``mods[k] = m_perm[k]``, and
  ``zero_diag[k] = (r_diag[k] = 0)``.

A rank-deficient channel has positive diagonals in MMSE mode, and its
streams are detected normally.

Rotation
~~~~~~~~

For a vector y of a ready packet, per sorted stream k < N_s::

    z_k   = sum over i = 0..7 of qh[k][i] * y_i   exact complex products
    t_k   = sat16(round(z_k, 15))                 per part, 14 fraction bits
    yt_k  = sat22(round(t_k * g, 12 - e))         per part, 10 fraction bits

with g and e the mantissa and exponent of the noise scale, as in Scaling,
y_i = 0 for the absent antennas i >= N_rx, and yt_k = 0 for k >= N_s. A not-ready or index-error vector uses a row of
zeros.

Tree
~~~~

The product is built with K = 16 survivors and a Schnorr-Euchner window of
W_se = 16 children per parent. A reduced build (K = 2, W_se = 2, 16
subcarriers, a two-entry queue and a four-beat output buffer) follows the same
rules with its own K and W_se. Its tree search takes 32 cycles less, so its
latency is L = 104, and its timestamp is the time base 102 cycles after the
input cycle minus 102 (134 in the product). It has eight receive antennas,
as the product has. In the reduced build N_sc runs
from 1 to 16 (a larger N_sc is DESC_INVALID), QUEUE_STATUS counts up to two
and the output buffer has five slots, four for data.

The tree has eight real rows. Row rho = 2k + a is the in-phase (a = 0) or
quadrature (a = 1) part of sorted stream k. Stage t = 1..8 handles row
rho = 8 - t, so the search starts with the quadrature part of sorted stream 3.
With N_s < 4, the stages of rows 2 N_s to 7 pass every survivor through
unchanged. A survivor holds a channel metric c, an a-priori metric a (both
unsigned 20 bits, 4 fraction bits), a residual b[rho] for every row below
(22 bits, 10 fraction bits) and its symbol choices. The root is one survivor
with c = a = 0 and b = yt.

The tree works on R and yt alone, in both QR modes. In MMSE mode
``|yt - R s|^2`` equals ``|y' - A s|^2 + |D s|^2`` up to a constant, where
y' is the scaled received vector, so the metric keeps the MMSE bias
``|D s|^2`` and the LLRs are those of this biased metric. The bias is not
removed, because subtracting its per-point terms would let partial
distances decrease along a path, and the best path of the unbiased metric
would need another search of the final list.

At a stage for row rho of stream k with r = r_diag[k] and 2^m points per
axis:

1. Children. The points are the odd integers s with ``|s| < 2^m``. A parent's
   children are the min(2^m, W_se) points nearest to b[rho] / r, nearest
   first.
   Equal distances put the lower point first. With r = 0 (``zero_diag[k]``)
   each parent has exactly one child, s = +1. Without a-priori data these
   children hold every child that can be among the K smallest keys. With
   a-priori data, on an axis with more points than W_se (1024-QAM and
   4096-QAM in the product, every modulation above QPSK in the reduced
   build) a point outside a parent's W_se nearest can have a smaller key,
   and it is not considered.
2. Metrics, with e = b[rho] - r s exact::

       q  = min(|e| >> 2, 65535)
       dc = (q * q) >> 12
       l2:          c' = usat20(c + dc)
       l-infinity:  c' = max(c, dc)
       a' = usat20(a + (pi(s) << apriori_scale))    pi = 0 with r = 0
       key = usat20(c' + a')

   pi(s) is the sum of ``|La_i|`` over the axis' bits i whose label bit
   disagrees with La_i: bit 1 with La_i > 0, or bit 0 with La_i < 0.
   La_i is the a-priori LLR of that bit (zero for a vector without a-priori
   data). An a-priori LLR of -128 counts with magnitude 128.
3. Selection. The candidates are listed by parent position, then child rank.
   The new list is the K candidates with the smallest key, sorted by key,
   equal keys in list order. Fewer than K candidates give a shorter list.
4. Update. For each survivor with symbol s at row rho of stream k, every
   stream j < k updates, with r_jk = r_off of (j, k)::

       a = 0 (in-phase):   b[2j] -= Re r_jk * s,   b[2j+1] -= Im r_jk * s
       a = 1 (quadrature): b[2j] += Im r_jk * s,   b[2j+1] -= Re r_jk * s

   each result sat22.

LLRs
~~~~

The final list is sorted, so entry 0 is the best path. For each bit of each
present stream, the counter-hypothesis is the first entry whose bit differs
from entry 0's. Then::

    mag = min((key(counter) - key(0)) >> llr_shift, 127), at least 1
    mag = clip                              if there is no counter-hypothesis
    LLR = +mag if entry 0's bit is 0, else -mag
    extrinsic mode: LLR = clamp(LLR - La, -127, 127)

La is the a-priori LLR of that bit from the vector's own a-priori beat (zero
without one). A stream with ``zero_diag`` set gives zero LLRs in both modes.
Not-ready and index-error vectors give zero LLRs. The LLRs are placed in user
order through ``perm``.

Time base and events
--------------------

The time base is a 64-bit counter. It is zero in the first cycle after reset
and increments at every rising edge. A load through TIME_CMD sets it to the
staged value in the cycle after the APB write, and it increments from there;
the load wins over the increment.

For every descriptor whose channel is not READY when the time base equals or
passes its deadline, DEADLINE_MISS is raised once. It is raised at the end of
the first cycle in which the descriptor is in the queue, the time base is at
least its deadline and its bank is not READY. A descriptor whose channel has
been given up (see Channel input) raises none from the edge of the give-up
on, and a descriptor that leaves the queue at that edge raises none.

An event takes effect at one edge: there it sets its STATUS bit, increments
its counter and updates LAST_EVENT. The table gives the edge at which each
event is raised and the delay in edges from there to the edge at which it
takes effect. An event that takes effect at edge e shows to a register read
set up in the cycle after e, and with its IRQ_ENABLE bit set, ``irq`` is high
from the cycle after that. For example, a vector dropped for framing at edge
J shows to a read set up in cycle J + 1 and raises ``irq`` in cycle J + 2. A
missed deadline D is raised at the end of the cycle in which the time base is
D, takes effect two edges later and shows to a read set up in cycle D + 3.

.. list-table::
   :header-rows: 1
   :widths: 6 18 34 32 10

   * - Code
     - Event
     - Raised when
     - Raised at the edge
     - Delay
   * - 0
     - NOT_READY
     - a vector is accepted whose channel rows are not written
     - of its join
     - 0
   * - 1
     - FRAMING_DROP
     - a vector or channel beat is dropped for framing (counts each)
     - at which it leaves its slice
     - 0
   * - 2
     - CHANNEL_DROP
     - a channel packet is dropped because its data finished first
     - at which its start beat leaves the slice
     - 0
   * - 3
     - DEADLINE_MISS
     - deadline reached before the packet's bank is READY
     - see above
     - 2
   * - 4
     - INDEX_ERROR
     - a vector's subcarrier index is not below N_sc
     - of its join
     - 0
   * - 5
     - CHANNEL_LENGTH
     - channel TLAST early or late
     - at which the early TLAST beat, the beat whose antenna group differs
       from its count, or for a late TLAST beat N_s x N_sc x N_rx / 4 - 1
       (from 0), leaves the slice
     - 0
   * - 6
     - APRIORI_ERROR
     - an a-priori beat does not match its vector
     - of the vector's join, or at which an older beat is dropped
     - 0
   * - 7
     - OVERRUN
     - a vector is dropped at the output (counts each)
     - t + L, for the vector of input cycle t
     - 1
   * - 8
     - QUEUE_OVERFLOW
     - descriptor push to a full queue that evicts no descriptor
     - that ends the access cycle of the DESC_PUSH write
     - 0
   * - 9
     - DESC_INVALID
     - descriptor push with an invalid field
     - that ends the access cycle of the DESC_PUSH write
     - 0
   * - 10
     - PACKET_SKIPPED
     - a descriptor is skipped by the channel or data side, evicted by a
       push, or its channel is given up to a later packet
     - at which the start beat or opening vector that skips it leaves its
       slice, that ends the access cycle of the evicting DESC_PUSH write, or
       at which its channel is given up
     - 1

DEADLINE_MISS and PACKET_SKIPPED each take effect one at a time, so the
delay in the table is the shortest. While several events of one code are
pending, one of them takes effect at every edge. Those of descriptors that
have left the queue go first, in the order they left (nearest the head first
among those that left at one edge), then those of the descriptors in the
queue, nearest the head first. For a descriptor that both sides skip, the
channel side's skip goes first. The two codes do not wait for each other. A
miss and a skip pending at the same edge, also of one descriptor, both take
effect there, and LAST_EVENT then shows DEADLINE_MISS.
For example, a descriptor whose deadline D is reached while it is queued and
which the opening vector of the next packet skips at edge D + 1 raises its
miss at D and its skip at D + 1, and both take effect at D + 2.

LAST_EVENT gives the code of the latest event and a packet id:

* FRAMING_DROP: the TUSER packet id of the dropped beat, the vector's if a
  vector and a channel beat take effect at the same edge;
* NOT_READY, INDEX_ERROR and OVERRUN: the TUSER packet id of the vector;
* APRIORI_ERROR: the packet id of the data packet the vector belongs to, also
  for an older a-priori beat dropped alone;
* every other code: the packet id of the descriptor concerned (pushed,
  skipped, evicted, given up, missed or dropped, or the open channel packet for
  CHANNEL_LENGTH).

Registers
---------

All registers are 32 bits. Reserved bits read zero. Writes to read-only
registers are ignored without an error, and a read of a write-only register
returns zero without an error. An access to an address not listed
completes with PSLVERR high; a write there has no effect and a read returns
zero. Every access completes in the cycle PENABLE is high.

Read data and PSLVERR are registered in the setup phase (PSEL high, PENABLE
low), so PRDATA does not depend on PADDR in the same cycle. A read returns
the register's value in the setup cycle, and the side effect of a TIME_LO
read (the capture of bits 63:32) happens at the end of the setup cycle. A
write takes effect at the end of the access cycle, as before.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ID
     - RO
     - [31:16] block code 0x424D. [15:8] major and [7:0] minor version of
       the release, 3 and 1 for release 3.1, so the register reads
       0x424D_0301
   * - 0x004
     - CTRL
     - RW
     - [0] enable (reset 1). While 0, no packet opens on either input; start
       beats wait. [1] counter clear, write 1, reads 0. It clears COUNT_0 to
       COUNT_10 and leaves STATUS and LAST_EVENT as they are
   * - 0x008
     - SETTINGS
     - RW
     - [0] norm: 0 l2, 1 l-infinity. [1] LLR mode: 0 a-posteriori,
       1 extrinsic. [7:4] LLR shift. [14:8] clip magnitude. [18:16] a-priori
       scale. Reset 0x0002_7F20
   * - 0x00C
     - PRIOR_WAIT
     - RW
     - [15:0] W, the most cycles a flagged vector waits at the join while no
       a-priori beat is there, 0 to 65535. Reset 0x0000_0100. Not shadowed:
       the running count is compared with the new value from the edge after
       the write
   * - 0x010
     - TIME_LO
     - RO
     - time base bits 31:0; a read also captures bits 63:32 for TIME_HI
   * - 0x014
     - TIME_HI
     - RO
     - time base bits 63:32 as captured by the last TIME_LO read. Reset 0
   * - 0x018
     - TIME_LOAD_LO
     - RW
     - staged time base bits 31:0
   * - 0x01C
     - TIME_LOAD_HI
     - RW
     - staged time base bits 63:32
   * - 0x020
     - TIME_CMD
     - WO
     - [0] write 1 to load the staged value
   * - 0x040
     - DESC_ID
     - RW
     - [7:0] packet id
   * - 0x044
     - DESC_NSC
     - RW
     - [12:0] N_sc
   * - 0x048
     - DESC_NSYM
     - RW
     - [15:0] N_sym
   * - 0x04C
     - DESC_STREAMS
     - RW
     - [2:0] N_s. [6:4], [10:8], [14:12], [18:16] modulation of streams 0 to 3
   * - 0x050
     - DESC_G
     - RW
     - [15:0] g, mantissa of the noise scale, UQ8.8. [18:16] e, its
       exponent
   * - 0x054
     - DESC_DEADLINE_LO
     - RW
     - deadline bits 31:0
   * - 0x058
     - DESC_DEADLINE_HI
     - RW
     - deadline bits 63:32
   * - 0x05C
     - DESC_NRX
     - RW
     - [3:0] N_rx, the receive antenna count, 4 or 8. It holds any value
       written, and the push checks it. [8] QR mode, 0 zero-forcing, 1 MMSE.
       Reset 0x0000_0004
   * - 0x060
     - DESC_PUSH
     - WO
     - [0] write 1 to push the staged descriptor
   * - 0x064
     - QUEUE_STATUS
     - RO
     - [2:0] descriptors in the queue
   * - 0x080
     - STATUS
     - W1C
     - bit n is event code n, sticky
   * - 0x084
     - IRQ_ENABLE
     - RW
     - bit n enables STATUS bit n onto ``irq``. Reset 0
   * - 0x090
     - LAST_EVENT
     - RO
     - [3:0] code, [15:8] packet id of the latest event (see Time base and
       events). Reset 0
   * - 0x0A0 + 4n
     - COUNT_n
     - RO
     - counter of event code n, n = 0..10, saturating at 2^32 - 1

Staging registers reset to zero, except DESC_NRX, which resets to 4, so a
host that never writes it describes 4-antenna packets. ``irq`` is registered: it is high in the
cycle after any enabled STATUS bit is set and low in the cycle after all
enabled bits are clear.

Meeting requests
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests in one cycle
     - Outcome
   * - W1C to STATUS and an event of that bit taking effect at the same edge
     - the bit stays set. The write clears only events that took effect at
       earlier edges.
   * - counter clear and an event taking effect at the same edge
     - the counter becomes the event's increment. The clear removes only
       events that took effect at earlier edges.
   * - time base load and increment
     - the load wins
   * - descriptor push and a descriptor leaving a full queue
     - the push is refused unless it evicts a stale descriptor, or in the
       reduced build a packet that holds a bank as described in Packets and
       descriptors (fullness is taken before the cycle)
   * - SETTINGS write and the copy into a packet context
     - the context takes the value before the write
   * - several events taking effect at the same edge
     - each sets its bit and counts; LAST_EVENT takes the lowest code
   * - channel start and data start on the same descriptor
     - independent, each side keeps its own position
   * - bank release and a channel start waiting for a bank
     - the start claims the bank in the cycle after the release
   * - a start beat waiting for a bank and an opening vector of a bank's
       packet, or of a later one, at the join in the same cycle
     - the data side has reached that packet, so no channel is given up
   * - a-priori beat reaching the join at the edge where the wait runs out
     - the beat is joined with the vector (the count only runs out at an
       edge with no beat at the join)
