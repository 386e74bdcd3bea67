Output unit
===========

The output unit packs decoded symbols into 16-word pages of a shared pool and
sends each burst to the stream only after its CLOSE has arrived. It takes one
item a cycle from the decoder with ``in.ready`` high in every cycle out of
reset, so the decoder never waits and a stalled sink never reaches the input.

Input pipeline
--------------

=====  ===============================================================
stage  work
=====  ===============================================================
0      accept the item, read the channel context (flop array)
1      pack, quota check, page allocation, pool write, context write,
       burst queue push, held count and flag update
=====  ===============================================================

The context of the item one ahead is written in the same cycle as the read
of the next one, so stage 1 takes the forwarded context when both items have
the same channel. Back-to-back items of one channel therefore run at full
rate.

A word is written to the pool when its sixteenth symbol arrives, or at CLOSE
when it holds at least one symbol. A word that starts a page takes a page
from the free list first. OPEN takes the burst's first page. An OPEN or a word
that would take the channel past its quota drops the burst: its chain goes
back to the free list in one splice, the channel ignores items until CLOSE,
``ctl.drop_valid`` pulses, and the dropped flag is set. The flag is cleared
when the channel's next status word is queued, and an APPLY marker leaves it
alone.

The status word is not written into the pool. It travels in the burst queue
entry with the first page number and is sent ahead of the payload. Word 0 of
the first page stays reserved, so page use matches the quota formula of the
specification.

Pool and free list
------------------

=================  ======================  ===================================
store              size (large, small)     contents
=================  ======================  ===================================
page pool          8,192 × 36, 2,048 × 36  payload word, fade, quality
link RAM           512 × 9, 128 × 7        next page of a chain
channel context    48 × 80, 8 × 76         packing word, bit count, pages
burst queue        512 × 34, 128 × 32      channel, first page, status fields
free page cache    52 × 9, 12 × 7          pages ready to allocate
output queue       8 × 46                  words for the stream
=================  ======================  ===================================

The pool has one port. Writes from the input pipeline take it first and the
drain reads in the other cycles. The link RAM has one write and one read port
with the same priority. The pool, the link RAM and the burst queue RAM all
register their read data before any logic uses it, so a read of each takes
two cycles.

Free pages form one linked list through the link RAM. After reset the pages
are handed out from a counter, so nothing depends on RAM contents. A dropped
burst is spliced onto the tail as a whole chain, and a drained page is
appended on its own. The head is followed at one page every two cycles. The
registered link data becomes the next read address in the cycle it arrives,
and is kept as the head after that. A cache of ready pages hides the refill
latency.

The cache depth of NUM_CH + 4 comes from the allocation rate. A channel takes
at most two pages on two consecutive items of its own (a CLOSE whose padded
word starts a page, then an OPEN), and otherwise at most one page per two of
its items, while the cache refills by one page every two cycles. Over any
window the allocations can therefore exceed the refill by at most NUM_CH, and
four more entries cover the refill latency.

The burst queue never holds more bursts than the pool has pages, because
every queued burst holds at least its first page. Its output stage has three
entries, one more than the read latency, and a push goes straight into the
stage while the RAM holds nothing, even past a read still in flight, which
lands in an older entry. A burst is therefore at the head in the cycle after
its push when nothing is ahead of it, and the next one follows in the cycle
after a pop, as in a queue of registers.

Drain
-----

The drain takes the oldest queued burst, sends its status word and then reads
its payload words page by page. It reads the link of the current page while
it is still on that page, and a page is released only after its link has been
read, because the free list rewrites the link of its tail page. The link is
asked for in the cycle after the drain enters a page and is needed for its
last word, at least 14 cycles later, so the two-cycle link read never holds
the drain. A page goes
back to the free list, and the channel's held count drops, when its last word
is read. Reads are issued only while the output queue and the two-cycle pool
read together hold fewer than eight words, so the queue never overflows and
``m_axis_tvalid`` once high holds with stable data until TREADY.
``ctl.deliver_valid`` pulses the cycle after the last word of a burst is
taken.

Events to control
-----------------

Every event is registered once before it leaves for control, and each can
come in every cycle.

==================  ===========================================================
event               pulses the cycle after
==================  ===========================================================
``retire_valid``    an APPLY marker is taken from the decoder
``drop_valid``      an OPEN, PAY or CLOSE drops the burst
``close_valid``     a CLOSE is taken, with its channel and end cause
``deliver_valid``   the sink takes the last word of a burst
==================  ===========================================================

The close event is sent for every CLOSE, including that of a burst already
dropped, which is otherwise ignored. Control counts FALSE_ALARMS from it, so
the count does not depend on the sink.

Latency
-------

The unit is not on the path from a sample to the framer's park report, so it
adds nothing to the latency that D_APPLY covers. An APPLY marker is retired
on ``ctl.retire_valid`` two cycles after it is accepted.

Settled here
------------

* The status word is carried by the burst queue, not by word 0 of the pool.
* A page is allocated when the first word that needs it is written. OPEN
  allocates the first page, so an OPEN on a channel with a zero quota (a
  disabled channel) is dropped.
* If the free list were empty for a channel still within its quota, the burst
  is dropped and ``overflow`` pulses. Admission rules this out.
* An APPLY marker inside an open burst, or a PAY or CLOSE outside one, is a
  protocol fault of the decoder and is caught by the bound checker only.
