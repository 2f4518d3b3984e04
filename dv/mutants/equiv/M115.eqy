# The extra pass of the loop writes only past the ends of its arrays, which has no effect. The
# queues' wide data takes the SAT solver minutes, so bitwuzla proves those partitions.
[gold]
read_slang --top ikr_host_payload gold/rtl/ikr_pkg.sv gold/rtl/ikr_host_pkg.sv gold/rtl/common/ikr_fifo.sv gold/rtl/common/ikr_ram_1r1w.sv gold/rtl/ikr_host_payload.sv
prep -top ikr_host_payload
async2sync

[gate]
read_slang --top ikr_host_payload rtl/ikr_pkg.sv rtl/ikr_host_pkg.sv rtl/common/ikr_fifo.sv rtl/common/ikr_ram_1r1w.sv rtl/ikr_host_payload.sv
prep -top ikr_host_payload
async2sync

[collect *]
join *

[strategy sat]
use sat
depth 5
noapply ikr_host_payload.u_output_queue.push_item
noapply ikr_host_payload.u_output_queue.storage
noapply ikr_host_payload.u_output_queue.stored_item
noapply ikr_host_payload.g_header.0.u_header_queue.storage
noapply ikr_host_payload.g_header.1.u_header_queue.storage
noapply ikr_host_payload.g_header.2.u_header_queue.storage
noapply ikr_host_payload.g_header.3.u_header_queue.storage

[strategy bitwuzla]
use sby
depth 2
engine smtbmc bitwuzla
apply ikr_host_payload.u_output_queue.push_item
apply ikr_host_payload.u_output_queue.storage
apply ikr_host_payload.u_output_queue.stored_item
apply ikr_host_payload.g_header.0.u_header_queue.storage
apply ikr_host_payload.g_header.1.u_header_queue.storage
apply ikr_host_payload.g_header.2.u_header_queue.storage
apply ikr_host_payload.g_header.3.u_header_queue.storage
