Flit format and link layer encoding
===================================

Every transfer on a link is a 256-byte flit. Its first 236 bytes carry TLPs, the
next six bytes carry link control, eight bytes of CRC-64 protect those 242 bytes,
and six bytes of Reed-Solomon parity protect everything before them. A port sends
one flit every four cycles, one 64-byte beat per cycle, and never leaves a gap
inside a flit or between flits while it transmits.

Byte numbering in this chapter is the flit byte index ``i`` from 0 to 255, in the
order the bytes are produced by the encoder. Multi-byte fields are big-endian
unless a table says otherwise.

Flit layout
-----------

.. list-table::
   :header-rows: 1

   * - Bytes
     - Content
   * - 0 to 235
     - TLP region, 59 DW
   * - 236 to 241
     - Link control
   * - 242 to 249
     - CRC-64 over bytes 0 to 241
   * - 250 to 255
     - FEC parity, three RS(255,253) codewords

The TLP region is counted in DW. DW ``k`` of a flit (0 to 58) is bytes ``4k`` to
``4k+3``, and byte ``4k`` is bits 31:24 of the DW.

Beats and lane striping
-----------------------

Beat ``b`` (0 to 3) of a flit carries bytes ``64b`` to ``64b+63``. Inside the
design a beat is a 512-bit vector in which flit byte ``64b+m`` sits at bits
``8m+7:8m``.

On PIPE the beat is striped over eight lanes of 64 bits. Lane ``L`` occupies PIPE
data bits ``64L+63:64L``, and at x8 its byte ``j`` (bits ``64L+8j+7:64L+8j``) is
flit byte ``64b+8j+L``. Flit byte ``i`` therefore travels on lane ``i mod 8``. At
x4 and x2 a beat takes two or four cycles on the lanes of the active group, and
the other lanes carry lane test blocks (Link training and recovery, section Lanes
and width). The table below holds at every width, with cycles of a flit in
place of beats.

.. list-table::
   :header-rows: 1

   * - PIPE signal
     - Transmit
     - Receive
   * - ``data_valid``
     - High in every cycle of every flit and lane test block; low while the port
       does not transmit and for a few cycles where it switches between blocks
       and flits
     - Low cycles are gaps and are skipped
   * - ``start_flit``
     - High with beat 0
     - Beat 0 is the beat with ``start_flit`` and ``data_valid`` high; the next
       three valid beats are beats 1 to 3

A receiver that sees ``start_flit`` before it has counted beats 1 to 3 drops the
partial flit and starts again at the new beat 0. A valid beat without
``start_flit`` where beat 0 is expected is ignored.

Link control
------------

Bytes 236 to 241 hold a 48-bit value, byte 236 bits 47:40 down to byte 241 bits
7:0.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Encoding
   * - 47:46
     - Flit type
     - 0 NOP, 1 payload, 2 training, 3 reserved
   * - 45:38
     - Sequence
     - Payload flit: its own sequence number. NOP flit: the next sequence
       number the transmitter will give a new payload flit
   * - 37:30
     - Ack
     - Last sequence number received in order
   * - 29:28
     - NAK kind
     - 0 none, 1 selective, 2 go-back-N, 3 repeat (see Replay)
   * - 27:23
     - NAK offset
     - Selective: NAKed sequence minus (ack + 1), modulo 256. Zero for the other
       kinds
   * - 22:21
     - Credit class
     - 0 posted, 1 non-posted, 2 completion, 3 no update
   * - 20:13
     - Header credit limit
     - Cumulative, modulo 256
   * - 12:1
     - Data credit limit
     - Cumulative in 16-byte units, modulo 4096
   * - 0
     - Reserved
     - 0

Sequence numbers are eight bits and wrap modulo 256. NOP and payload flits carry
the current ack, NAK and credit update alike, so an idle link still returns acks
and credits. A resent payload flit keeps its TLP region and sequence number, and
gets the link control current at the time it is resent. The fields of a training
flit are described below.

CRC-64
------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
   * - Generator
     - 0x42F0E1EBA9EA3693 (x^64 term implied)
   * - Initial value
     - All ones
   * - Input
     - Bytes 0 to 241 in increasing order, each byte most significant bit first
   * - Reflection
     - None, on input or output
   * - Final XOR
     - None
   * - Placement
     - Byte 242 holds CRC bits 63:56, byte 249 bits 7:0
   * - Check value
     - ASCII "123456789" gives 0x9D13A61C0E5B0FF5

The CRC is a plain shift register. For each input bit ``d``, the feedback is
``crc[63] ^ d``, the register shifts left by one and, when the feedback is one, is
XORed with the generator. Over 242 zero bytes the CRC is 0x2317AC720D4A7B4F.

The receiver checks the CRC after FEC correction. A flit whose corrected bytes
fail the check is uncorrectable, and none of its fields are used.

Reed-Solomon FEC
----------------

Three interleaved codewords of a shortened RS(255,253) code follow the CRC. Each
corrects one byte, so together they correct any error confined to three
consecutive bytes.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
   * - Field
     - GF(2^8) with polynomial x^8 + x^4 + x^3 + x^2 + 1 (0x11D)
   * - Primitive element
     - alpha = 2
   * - Generator
     - g(x) = (x - 1)(x - alpha) = x^2 + 3x + 2
   * - Interleave
     - Byte ``i`` belongs to codeword ``i mod 3``
   * - Coefficient order
     - Within a codeword, the bytes in increasing ``i`` are the coefficients from
       the highest degree down
   * - Encoding
     - Systematic, parity = m(x) x^2 mod g(x)

Each codeword is simply every flit byte with ``i mod 3`` equal to its number, in
increasing order, ending with its two parity bytes (the x^1 coefficient, then the
x^0 coefficient). Bytes 0 to 249 are data for the code, including the link
control and CRC bytes.

.. list-table::
   :header-rows: 1

   * - Codeword
     - Data bytes
     - Parity x^1
     - Parity x^0
     - Coefficients
   * - 0
     - 0, 3, ..., 249 (84 bytes)
     - 252
     - 255
     - 86
   * - 1
     - 1, 4, ..., 247 (83 bytes)
     - 250
     - 253
     - 85
   * - 2
     - 2, 5, ..., 248 (83 bytes)
     - 251
     - 254
     - 85

The degree of byte ``i`` in its codeword is ``(last - i) / 3``, where ``last`` is
255, 253 and 254 for codewords 0, 1 and 2. As an example, byte 0 is the
coefficient of x^85 in codeword 0 and byte 249 that of x^2.

The receiver computes the syndromes S0 = c(1) and S1 = c(alpha) of each codeword.
Both zero means no error. A single error of value ``e`` at degree ``d`` gives S0 =
``e`` and S1 = ``e`` alpha^d, so the byte at the degree ``d`` for which S0 alpha^d =
S1 is corrected by XORing S0 into it. When only one syndrome is zero, or no
degree of that codeword matches, the codeword is left as received and the CRC
check decides.

The lite build sends bytes 250 to 255 as zero and ignores them on receive. The
flit layout and the CRC are the same in both builds.

A flit of 242 zero bytes has CRC bytes 23 17 AC 72 0D 4A 7B 4F and FEC bytes BD
22 2F 5B 08 7A (bytes 250 to 255).

Flit types
----------

Payload flits
~~~~~~~~~~~~~

A payload flit carries TLPs in its TLP region and takes the next sequence number.
Every payload flit is kept in the replay buffer until it is acked.

NOP flits
~~~~~~~~~

A NOP flit has an all-zero TLP region. Its sequence field is the next sequence
number the transmitter will use, so a receiver that sees it can tell that payload
flits before it were lost. NOP flits are never stored or replayed. A transmitter
sends one at every flit slot where it has no resend and no new payload flit ready,
and while the replay window is full.

Training flits
~~~~~~~~~~~~~~

A training flit has flit type 2 and zero in every other link control field. Its
TLP region bytes 0 to 11 hold one training set, and bytes 12 to 235 are zero.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0
     - Kind (0x01 TS1, 0x02 TS2)
   * - 1
     - Link number
   * - 2
     - Lane count
   * - 3
     - Control: bit 7 trained from detect, bit 6 disable link, bit 5 hot reset,
       bits 4:0 zero
   * - 4 to 11
     - Posted, non-posted and completion initial credits, 20 bits each (8-bit
       header credit, then 12-bit data credit), then four zero bits, as one
       64-bit big-endian value

An initial credit of zero means infinite. A TS1 from link 0 with eight lanes,
trained from detect, offering 64 posted headers and 0x700 posted data units, 32
non-posted headers and 0x10 non-posted data units and infinite completion
credits, has bytes 0 to 11 equal to 01 00 08 80 40 70 02 00 10 00 00 00.

Training flits carry CRC and FEC like any other flit and take no sequence number.
The receiver reports only training flits that pass the CRC check.

TLP packing
-----------

Seen across payload flits in sequence order, the TLP regions form one DW stream of
59 DW per flit. TLPs are placed into that stream back to back. A TLP may start at
any DW of a region and continues, header or payload, at DW 0 of the next payload
flit when it reaches DW 58. NOP, training and resent flits that the transmitter
sends in between carry no part of the stream.

A TLP is its 3-DW or 4-DW header followed by its payload, ``length`` DW long when
the type has a payload. A payload flit can end early only at a TLP boundary. From
there to DW 58 the region is filled with NOP DWs, which are all zero. NOP DWs
appear nowhere else, so the receiver, on finding a zero type byte where a TLP
would start, skips the rest of that region and resumes at DW 0 of the next payload
flit.

A payload flit always holds at least one DW of a TLP, and a slot with nothing to
send carries a NOP flit. The DWs a payload flit holds may still all be zero. For
example, when a write ends in a DW whose only enabled byte is zero and that DW
lands alone in DW 0 of a flit, the rest of that region is NOP DWs and the whole
TLP region is zero. The flit type tells a payload flit from a NOP flit,
never the region contents. A payload flit is empty only when no TLP is open at its
DW 0 and its type byte there is zero, and a transmitter never sends one.

The receiver delineates TLPs by the type byte and, for types with a payload, the
length field. A type byte other than the eight TLP types below, or a payload
length of 0 or more than 128 DW, cannot be delineated. The receiver reports it as
a malformed TLP with its header and drops the rest of that region.

TLP headers on the wire
-----------------------

Header DWs are sent in order, each DW big-endian.

.. list-table:: Type byte, DW0 bits 31:24
   :header-rows: 1

   * - Value
     - TLP
     - Header
     - Payload
   * - 0x00
     - NOP DW
     - 1 DW
     - none
   * - 0x01
     - MRd, 32-bit address
     - 3 DW
     - none
   * - 0x02
     - MRd, 64-bit address
     - 4 DW
     - none
   * - 0x04
     - CfgRd
     - 3 DW
     - none
   * - 0x0A
     - Cpl
     - 3 DW
     - none
   * - 0x41
     - MWr, 32-bit address
     - 3 DW
     - ``length`` DW
   * - 0x42
     - MWr, 64-bit address
     - 4 DW
     - ``length`` DW
   * - 0x44
     - CfgWr
     - 3 DW
     - ``length`` DW (1)
   * - 0x4A
     - CplD
     - 3 DW
     - ``length`` DW

Bit 6 of the type byte marks a type with payload.

.. list-table:: DW0, every TLP
   :header-rows: 1

   * - Bits
     - Field
   * - 31:24
     - Type
   * - 23:19
     - Reserved, 0
   * - 18
     - IDO
   * - 17
     - RO
   * - 16
     - NS
   * - 15:10
     - Reserved, 0
   * - 9:0
     - Length in DW

.. list-table:: Requests (MRd, MWr, CfgRd, CfgWr)
   :header-rows: 1

   * - DW
     - Bits
     - Field
   * - 1
     - 31:16
     - Requester ID
   * - 1
     - 15:8
     - Tag
   * - 1
     - 7:4
     - Last DW byte enables
   * - 1
     - 3:0
     - First DW byte enables
   * - 2
     - 31:0
     - Memory, 3 DW: address bits 31:2, then 00
   * - 2
     - 31:0
     - Memory, 4 DW: address bits 63:32
   * - 3
     - 31:0
     - Memory, 4 DW: address bits 31:2, then 00
   * - 2
     - 31:24
     - Configuration: bus
   * - 2
     - 23:19
     - Configuration: device
   * - 2
     - 18:16
     - Configuration: function
   * - 2
     - 15:12
     - Configuration: reserved, 0
   * - 2
     - 11:2
     - Configuration: register number
   * - 2
     - 1:0
     - Configuration: 0

A memory request uses the 3-DW form exactly when address bits 63:32 are zero.

.. list-table:: Completions (Cpl, CplD)
   :header-rows: 1

   * - DW
     - Bits
     - Field
   * - 1
     - 31:16
     - Completer ID
   * - 1
     - 15:13
     - Status: 0 success, 1 unsupported request, 4 completer abort
   * - 1
     - 12
     - Reserved, 0
   * - 1
     - 11:0
     - Byte count, remaining bytes including this completion, 0 encodes 4096
   * - 2
     - 31:16
     - Requester ID
   * - 2
     - 15:8
     - Tag
   * - 2
     - 7
     - Reserved, 0
   * - 2
     - 6:0
     - Lower address

Payload byte 0 is the byte at the DW-aligned start address. It is the first byte
after the header on the wire.

Worked example
--------------

A posted write of 512 bytes to address 0x0000_0001_2345_6700 from requester
0x0100 with all byte enables set is an MWr with a 4-DW header and a length of 128
DW, 528 bytes in all. Its header bytes are:

.. list-table::
   :header-rows: 1

   * - DW
     - Bytes
     - Meaning
   * - 0
     - 42 00 00 80
     - MWr 64-bit, no attributes, length 128
   * - 1
     - 01 00 00 FF
     - Requester 0x0100, tag 0, byte enables F and F
   * - 2
     - 00 00 00 01
     - Address bits 63:32
   * - 3
     - 23 45 67 00
     - Address bits 31:2, then 00

Say the TLP before it ends at DW 49 of payload flit ``n``. The MWr then occupies
132 DW of the stream, spread over four payload flits.

.. list-table::
   :header-rows: 1

   * - Flit
     - DW
     - Flit bytes
     - Content
   * - ``n``
     - 50 to 53
     - 200 to 215
     - Header
   * - ``n``
     - 54 to 58
     - 216 to 235
     - Payload bytes 0 to 19
   * - ``n+1``
     - 0 to 58
     - 0 to 235
     - Payload bytes 20 to 255
   * - ``n+2``
     - 0 to 58
     - 0 to 235
     - Payload bytes 256 to 491
   * - ``n+3``
     - 0 to 4
     - 0 to 19
     - Payload bytes 492 to 511

In flit ``n+3`` the next TLP starts at DW 5. If there is none, DW 5 to 58 are NOP
DWs and the flit is sent with the link control, CRC and FEC computed over it.

Flit byte 200 is byte 8 of beat 3, so the header's first DW travels on lanes 0 to
3 as byte 1 of those lanes in the last cycle of flit ``n``. Flits ``n+1`` to
``n+3`` take the three sequence numbers after that of flit ``n``, whatever NOP or
resent flits the transmitter sends in between.

Transmitter
-----------

The flit packer divides time into four-cycle flit slots and decides at the start
of each slot what the slot carries. The choices, in priority order, are:

#. nothing, while the link state machine holds ``transmit_enable`` low
   (``data_valid`` stays low for the whole slot),
#. a training flit, while ``training_enable`` is high,
#. a resend, when the replay engine offers beat 0 of a flit on ``resend_valid``,
#. a new payload flit, when a TLP region is ready and ``window_full`` is low,
#. a NOP flit.

TLPs are packed into a region build buffer as they arrive from the order queues.
The packer accepts a header either on its own or in the same cycle as the last
payload beat of the previous TLP, so a stream of 512-byte writes needs eight
cycles per TLP. A full region moves to a ready register, and the overflow starts
the next region. In the last cycle of a slot, a partly built region is closed with
NOP padding if no TLP is open in it, so an idle link sends a short TLP in the next
slot. A region that ends inside a TLP is never closed early. A payload beat that
arrives late therefore only delays the region, and the slot goes out as a NOP or
resend flit instead. The ready region is copied out at the start of its slot, so
the next region can complete during the slot.

The replay engine sees a new payload flit as four writes on consecutive cycles,
starting the cycle after the slot starts, with ``replay_write_sequence`` equal to
``next_sequence`` as it was at the slot start. ``new_flit_sent`` pulses with the
write of beat 0. A resend is taken only at a slot start and its four beats are
taken on consecutive cycles. The ack, NAK and credit update fields are sampled in
the last cycle of the slot. ``nak_sent`` and ``update_sent`` pulse in the next
cycle, once for each NOP, payload or resent flit that carried a NAK or an update,
and ``training_sent`` pulses once per training flit.

The CRC and parity of each beat are computed in the cycle after it is selected
and folded into running values in the next. Beats 0 to 2 leave for PIPE before
beat 3 is complete, and the CRC bytes and their share of the parity are added to
beat 3 in the output stage.

Receiver
--------

The flit decoder registers the PIPE inputs, counts beats from ``start_flit`` and
skips cycles without ``data_valid``. While the link is in detect or disabled it
ignores the lanes. The syndromes of the three codewords accumulate as beats
arrive. One cycle after beat 3, every byte position compares S0 alpha^d with S1
and the matching byte is corrected. The next cycle checks the CRC over the
corrected flit, and the flit then goes to the replay engine, the credit manager
and the link state machine as a burst of two cycles, one 1024-bit half of the flit
in each. A correction in a flit that
passes the CRC reports a corrected FEC error, and a CRC failure reports an
uncorrectable flit.

The unpacker reads accepted flits from the hold buffer in sequence order. It
reads half 0 of flit U and, in the next cycle, half 1 together with
``hold_release``, so the buffer must show the next flit on ``hold_available`` in
the cycle after the release. A window of three flits holds what has been read.
The parser looks at two adjacent flits and, in one cycle, can send the last
payload beat of one TLP and the header of the next. Headers and payload beats
leave on separate channels, each behind a two-entry queue. The header of the next
TLP can therefore be valid before the previous TLP's beats have been taken, and
the receive checker takes a header only after the beats of the TLP before it.

In the unit testbench the unpacker drains held flits of 512-byte writes in two
cycles per flit, twice the link rate. Small TLPs are limited by the one start per
cycle, so held flits of 64-byte completions drain at about 1.25 times the link
rate.

Latency
-------

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - Header of a 512-byte MWr accepted to the first PIPE beat of its flit, idle
       link
     - 10, plus up to 3 to reach a slot start
   * - Header of a TLP without payload accepted to its first PIPE beat, idle link
     - 6, plus up to 3
   * - Last PIPE beat of a flit to the first cycle of its burst
     - 4
   * - ``hold_available`` to the TLP header at the receive checker
     - 3

The 512-byte write waits for its first region to fill, which takes the header
cycle and four payload beats.
