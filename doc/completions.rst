Tags and completions
====================

Each port's tag tracker owns the 256 tags of the port's outbound non-posted requests (MRd, CfgRd
and CfgWr) and the 32 KB completion buffer in which their data is gathered. The host bridge asks
for a tag before it queues a request. The tracker then matches every completion against the
state of its tag, writes good data into the buffer, and hands each finished request back to the
host bridge in the order the tags were granted.

Tag grant
---------

A tag request is granted in the cycle tag_request_ready is high. The grant is the head of the
free list. The free list is filled by logic after each port reset, one tag a cycle in the order
0 to 255, so no request is granted in the first 256 cycles after reset. The tracker holds
tag_request_ready low while the free list is being filled, while the port is contained, when no
tag is free, and when the completion buffer cannot take the request.

The completion buffer is a ring of 512 chunks of 64 bytes, in two banks of 256 chunks (even
chunks in bank 0, odd chunks in bank 1). A grant reserves the chunks its data will touch when it
is stored at its own address offset, ceil((lower address bits 5:2 + length) / 16) chunks, taken
in ring order. A CfgWr takes none. A 512-byte read starting 4 bytes into a chunk takes nine.
Because requests return in grant order, chunks are also freed in ring order, and a request that
has been granted always has room for all its data. The write side takes one 1024-bit write a
cycle (one chunk in each bank) while the return side reads one chunk a cycle.

Request state
-------------

The state of every tag is kept in one table, which a three-stage pipeline reads and updates. The
pipeline takes one operation a cycle, chosen in rotation among a new grant, a completion header
and a timeout check. An operation sees every earlier operation's result, through a bypass where
the table write has not yet happened. Two operations on one tag therefore always act in the order
they entered the pipeline, which is why a completion and the timeout of its request in adjacent
cycles end the request exactly once.

For each outstanding request the table holds the remaining byte count, the expected lower address
of the next completion, the DW position of the next completion in the request's chunks, the
request kind and attributes, and the grant slot that identifies this use of the tag.

Completion checks
-----------------

Each completion is checked against its tag's state in the order of the table below. The first
rule that applies decides. Byte count 0 is taken as 4096.

=============================================== ================ ===============================
Condition                                       Event            Action
=============================================== ================ ===============================
requester ID is not the one the request was     ErrUnexpectedCpl drop
granted with, or the tag has no outstanding
request
status is not success                           ErrCplStatus     end the request with error
a Cpl with success for a read, or a CplD        ErrCplLength     end with error, quarantine
for a CfgWr
byte count is above the remaining byte count    ErrUnexpectedCpl drop as a duplicate, the request
(a CplD repeating data already received)                         goes on
byte count is below the remaining byte count,   ErrCplLength     end with error, quarantine
or lower address is not the expected one
otherwise                                       none             write the payload, end the
                                                                 request with success when the
                                                                 byte count is used up
=============================================== ================ ===============================

The requester ID of a request is control.requester_id in the cycle of its grant, and it is kept
with the tag's state. A presetn that returns REQUESTER_ID to zero therefore does not turn the
completions of requests already sent into unexpected ones, and they complete as usual.

A successful Cpl ends a CfgWr, and the byte count and lower address of a CfgWr's completion are
not checked. A completion that ends a request with success is the one whose payload reaches the
end of the remaining byte count. The receive checker has already rejected a
CplD whose length disagrees with its own byte count and lower address (rule M9 of the TLP
header chapter), so a completion that passes these checks always fits the chunks of its request.

A dropped completion never writes the buffer. Its payload beats are accepted and discarded.
Every event goes to the error unit with the completion's wire header. Unexpected and duplicate
completions are advisory by default. Length and status errors are non-fatal and end the host's
read or configuration write with SLVERR.

Multi-completion reassembly
---------------------------

Data is stored at its address offset within the request's chunks. The first completion starts
at lower address bits 5:2 of the first chunk and every later one starts on a chunk boundary,
because completions other than the last end on a 64-byte boundary. Two completions therefore
never share a chunk. The write side shifts each 128-byte payload beat into place and writes up
to two chunks a cycle. A completion that starts inside a chunk may need one cycle more than it
has beats, in which the payload input is held. The return side shifts the data back, so the host
bridge gets the read packed from its first DW.

Example: an MRd of 40 DW at address 0x1008 is granted chunks 20 to 22 (offset 8 bytes, 168
bytes in all). The partner returns a CplD with lower address 0x08, byte count 160 and 14 DW,
which fills chunk 20 from byte 8, then a CplD with lower address 0x40, byte count 104 and 26 DW,
which fills chunk 21 and 40 bytes of chunk 22.

Completion timeout
------------------

A request times out when it has had no final completion after control.cpl_timeout_us
microseconds. The timeout is counted on the port's microsecond tick, so it fires between
cpl_timeout_us and cpl_timeout_us + 1 microseconds after the grant. Values below 50 are taken as
50 and values above 50,000 as 50,000. Requests are checked in grant order, each one entering the
state pipeline once it is due, so a request that completes in the same cycle sees either its
completion or its timeout, never both. A timeout raises ErrCplTimeout (non-fatal), ends the
request with error and quarantines the tag.

Tag quarantine
--------------

A tag is quarantined when its request times out and when a completion error leaves the
remaining length unknown (the ErrCplLength cases). A bad status ends the completer's part of the
request, so it does not quarantine. The quarantine starts when the failed request has been
returned to the host bridge and lasts one more timeout period, measured the same way as the
timeout. Completions for a quarantined tag find no outstanding request and are dropped as
unexpected before any buffer write. A quarantined tag goes back to the free list when its period
ends, or at a port reset, which clears the tracker. A request ended by a flush (see Containment
and link loss below) also quarantines its tag.

At every cycle after the free list is filled, free, outstanding and quarantined tags sum to 256.

Completion flood
----------------

The tracker counts unexpected and duplicate completions in windows of one microsecond. When the
count in one window goes above control.flood_limit, ErrCplFlood is raised once for that window.
Its default severity is uncorrectable. A flood_limit of zero disables the check.

Release to the host bridge
--------------------------

Finished requests leave on host_return in grant order. A read returns ceil(4 x length / 64)
beats packed from its first DW, and a CfgWr returns one beat with a byte count of zero. A
request that ended with an error returns the same number of beats with ``error`` set on every beat
and its data zero.

A successful request is released only when the posted writes that arrived before its final
completion have their B responses. The stamp of the final completion is compared with the
master bridge's B counts, modulo 2^16 (the release waits while count - stamp, taken as a signed
16-bit number, is negative).

================================================ =======================================
Request and final completion                     Released when
================================================ =======================================
both with RO set                                 at once
both with IDO set, and not both with RO          b_count_bucket of the completer's bucket
                                                 has reached the stamp's bucket count
otherwise                                        b_count_total has reached the stamp's total
================================================ =======================================

The tag goes back to the free list, or into quarantine, when the last beat of its request is
accepted on host_return. Its chunks are freed when their last read is issued.

Containment and link loss
-------------------------

The tracker flushes its requests when the port is contained and when the link is out of service,
which means any link state other than L0 and recovery. A link that leaves L0 or recovery for
detect or disabled without containment (DISABLE_LINK, or a surprise link down whose error is
masked or not uncorrectable) can never deliver the completions of the requests it carried, so
they end at once instead of at their timeout. While the port is flushing the tracker grants no
new tags and ends every outstanding request, finished or not, with error. Requests are returned
in grant order at one beat a cycle without waiting for their stamps. A request whose beats had
already started continues as it was. The receive checker forwards no completions while the port
is contained.

A flush clears the outstanding state of every tag, so a completion that still arrives for one of
these requests is dropped as unexpected. It lasts as long as its cause and in any case until every
request granted before it has been fetched for return. The tags of requests that had not finished
go into quarantine, because after a link loss the partner may still answer them once the link
has trained again. Ended requests return at the same rate as on containment, so the bound of
2,000 cycles for outstanding responses applies to them too. The port is not available for new
requests until the link is back in L0, because a link out of service counts as not trained for
the host bridge.

Clearing ENABLE alone, as presetn does, leaves a link in L0 or recovery in service (see Link
training and recovery), so it does not flush. Requests already sent then complete normally.

The tracker reports idle when no request is outstanding and no completion is being processed.
Quarantined tags do not count as outstanding.
