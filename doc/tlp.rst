TLP headers
===========

Every TLP on the link starts with a header of three or four doublewords (DW). Each DW is sent
big-endian, so byte 0 of the header is bits 31:24 of DW0. Inside the design a header travels in
decoded form. The flit packer builds the wire form and the receive checker parses it, and no
other unit sees it. The raw header handed to the receive checker is 16 bytes wide with byte 0 in
bits 127:120, and a 3-DW header is padded with four zero bytes.

Payload length is counted in DW. The maximum payload is 512 bytes (128 DW), and the maximum read
request on the link is also 512 bytes. The length value 0, which would encode 1024 DW, is never
used. A payload always starts at the DW named by the address, so payload byte 0 is the byte at
address & ~3.

Type byte
---------

DW0 bits 31:24 hold the format and type byte. Bit 6 of the byte marks a TLP with payload.

======== ======= ========= ======= ==========
Value    TLP     Header    Payload Class
======== ======= ========= ======= ==========
0x00     NOP     1 DW      none    none
0x01     MRd     3 DW      none    non-posted
0x02     MRd     4 DW      none    non-posted
0x04     CfgRd   3 DW      none    non-posted
0x0A     Cpl     3 DW      none    completion
0x41     MWr     3 DW      yes     posted
0x42     MWr     4 DW      yes     posted
0x44     CfgWr   3 DW      1 DW    non-posted
0x4A     CplD    3 DW      yes     completion
======== ======= ========= ======= ==========

A NOP is a single all-zero DW that pads the TLP region of a flit. The unpacker skips it, so it
never reaches the receive checker.

Common fields
-------------

====== ====== ==========================================================
DW     Bits   Field
====== ====== ==========================================================
DW0    31:24  type byte
DW0    23:19  reserved, zero
DW0    18     IDO, ID-based ordering
DW0    17     RO, relaxed ordering
DW0    16     NS, no snoop (carried, no effect in this design)
DW0    15:10  reserved, zero
DW0    9:0    length in DW
====== ====== ==========================================================

Requests
--------

MRd, MWr, CfgRd and CfgWr share DW1.

====== ====== ==========================================================
DW     Bits   Field
====== ====== ==========================================================
DW1    31:16  requester ID
DW1    15:8   tag
DW1    7:4    last DW byte enables
DW1    3:0    first DW byte enables
====== ====== ==========================================================

A memory request uses the 3-DW form when address bits 63:32 are zero. DW2 then holds address
bits 31:2 followed by two zero bits. Otherwise it uses the 4-DW form, with address bits 63:32 in
DW2 and address bits 31:2 followed by two zero bits in DW3.

A configuration request is always 3 DW with a length of 1. DW2 holds bus (31:24), device
(23:19), function (18:16), four reserved zero bits (15:12), register number (11:2) and two zero
bits (1:0). In the decoded header these fields sit in address bits 27:0 as a configuration-window
byte offset (bus in 27:20, device in 19:15, function in 14:12, register in 11:2).

Completions
-----------

Cpl and CplD are always 3 DW. A Cpl carries no payload and its length field is zero.

====== ====== ==========================================================
DW     Bits   Field
====== ====== ==========================================================
DW1    31:16  completer ID
DW1    15:13  status (0 success, 1 unsupported request, 4 completer abort)
DW1    12     reserved, zero
DW1    11:0   byte count, the bytes still to come including this
              completion (0 encodes 4096)
DW2    31:16  requester ID
DW2    15:8   tag
DW2    7      reserved, zero
DW2    6:0    lower address, bits 6:0 of the first byte returned
====== ====== ==========================================================

A completer may split a read into several completions. Every completion except the last ends on
a 64-byte address boundary (the read completion boundary), and the completions of one request
are sent in address order. An unsuccessful completion is a Cpl, never a CplD, and ends the
request.

Byte enables
------------

For a request of length 1 the last DW byte enables must be zero, and the first DW byte enables
may take any value, including zero. For length 2 both fields must be nonzero. For length 3 and
more the enabled bytes must be contiguous, so the first DW byte enables are 1111, 1110, 1100 or
1000 and the last DW byte enables are 0001, 0011, 0111 or 1111.

Malformed TLPs
--------------

The receive checker rejects a TLP as malformed when any rule below fails. It raises
ErrMalformed with the raw header and drops the TLP with its payload. The default severity is
uncorrectable, so the port goes into containment.

===== ==================================================================================
Rule  Malformed when
===== ==================================================================================
M1    the type byte is none of the eight TLP types in the table above (NOP is not one
      of them). The unpacker finds this case first and drops the rest of the region
      (Flit format and link layer encoding, section TLP packing).
M2    a reserved field is nonzero (DW0 23:19 and 15:10, address bits 1:0 of a memory
      request, DW2 15:12 and 1:0 of a configuration request, DW1 bit 12 and DW2 bit 7 of
      a completion)
M3    a Cpl has a length other than 0, or any other type has a length of 0 or above 128
M4    a CfgRd or CfgWr has a length other than 1
M5    a 4-DW memory request has address bits 63:32 equal to zero
M6    a memory request crosses a 4 KB boundary (address bits 11:2 plus length above 1024)
M7    the byte enables break the rules of the section above
M8    a completion has a status other than 0, 1 or 4, or a CplD has a status other than 0
M9    a CplD's length disagrees with its byte count and lower address (see below)
===== ==================================================================================

For M9 let n be ceil((lower address bits 1:0 + byte count) / 4), the DW that would finish the
request. A CplD is malformed when its length is above n, or when its length is below n and the
completion does not end on a 64-byte boundary, that is, when (lower address bits 6:2 + length)
mod 16 is not zero. For example, a CplD with lower address 0x04, byte count 120 and length 15
ends at byte 0x40 and is correct, while the same completion with length 14 is malformed.

A malformed TLP is never counted as unsupported as well.

Unsupported requests
--------------------

A well-formed request that this root complex does not serve is an unsupported request. The
checker raises ErrUnsupportedRequest with the raw header. The default severity is non-fatal.

===== =========================================================================
Rule  Unsupported when
===== =========================================================================
U1    the request is a CfgRd or CfgWr, because the root complex has no
      configuration space that the link can reach
U2    an MRd or MWr addresses bytes outside the inbound window, that is, address
      is below control.dma_base or address + 4 x length - 1 is above
      control.dma_limit (both limits inclusive)
===== =========================================================================

A posted request that is unsupported is dropped with its payload. A non-posted one is answered
with a UR completion through the transmit completion queue. The UR completion has the fields
below.

================ ===============================================================
Field            Value
================ ===============================================================
type             Cpl, length 0
status           1 (unsupported request)
completer ID     control.requester_id
requester ID     copied from the request
tag              copied from the request
RO, IDO, NS      copied from the request
byte count       4 x length of the request (4 for a configuration request)
lower address    request address bits 6:2 followed by 00 (0 for configuration)
================ ===============================================================

Routing and ordering stamps
---------------------------

The checker sends every good TLP to one place.

=========== =========================================================
TLP         Destination
=========== =========================================================
MWr         RX posted queue, header and payload
MRd         RX non-posted queue, header with stamp
Cpl, CplD   tag tracker, header with stamp and payload
=========== =========================================================

The checker counts the posted TLPs it forwards, in total and per bucket, where the bucket of a
posted TLP is requester ID bits 2:0. Both counts are 16 bits and wrap. Each MRd and each
completion carries a stamp with the total count and the count of its own bucket as they stood
when it arrived. The bucket of an MRd is its requester ID bits 2:0 and that of a completion is
its completer ID bits 2:0. A posted TLP that is malformed or unsupported is not counted.

Every TLP that reaches the checker is reported to the credit manager on rx_consume with its
class and its data units, ceil(4 x length / 16), so that credit overflow is seen even for TLPs
that are dropped. A TLP that the checker drops gives its credits back at once, because no
receive queue will ever release them.

While the port is contained the checker drops every TLP without checks or error events.

The header path takes three cycles from the cycle the unpacker's header is accepted to the
cycle the routed header is valid at the checker's output. Payload beats pass through one
register stage.
