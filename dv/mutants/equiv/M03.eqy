# The captured link control is read only while control_valid or nak_valid is high, so these
# registers and the two valid flags are left unmatched and proved by induction together
[gold]
read_slang --top ikr_replay_transmit gold/rtl/ikr_pkg.sv gold/rtl/common/ikr_ram_1r1w.sv gold/rtl/ikr_replay_transmit.sv
prep -top ikr_replay_transmit
async2sync

[gate]
read_slang --top ikr_replay_transmit rtl/ikr_pkg.sv rtl/common/ikr_ram_1r1w.sv rtl/ikr_replay_transmit.sv
prep -top ikr_replay_transmit
async2sync

[match *]
gold-nomatch control_*
gate-nomatch control_*
gold-nomatch nak_valid
gate-nomatch nak_valid
gold-nomatch nak_kind
gate-nomatch nak_kind
gold-nomatch nak_sequence
gate-nomatch nak_sequence
gold-nomatch nak_slot
gate-nomatch nak_slot
gold-nomatch ack_step
gate-nomatch ack_step
gold-nomatch ack_take
gate-nomatch ack_take
gold-nomatch nak_live
gate-nomatch nak_live
gold-nomatch nak_go_back
gate-nomatch nak_go_back
gold-nomatch nak_queue
gate-nomatch nak_queue

[collect *]
join *

[partition *]
amend nak_accepted

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
