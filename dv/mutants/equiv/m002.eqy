# m002: wider zero-extension of pop_count in the receive slot queue
#
# Run from the root of the mutant's copy, with the unchanged queue under
# build/equiv/gold. The queue is read once for each shape the link port builds
# (REQ, RSP, SNP, then WRT and DAT, as set in the header and data buffers),
# and the four sit under one top. The bank RAMs are black boxes on both sides.

[gold]
read_slang -I rtl/include --top rk_rx_slot_queue -G DEPTH=256 -G STAGE_DEPTH=8 -G WINDOW=1 --blackboxed-module rk_ram_1r1w -f rtl/common.f -f dv/macros/macros.f build/equiv/gold/rtl/link/rk_rx_slot_queue.v
rename rk_rx_slot_queue rk_rx_slot_queue_header
read_slang -I rtl/include --top rk_rx_slot_queue -G DEPTH=256 -G STAGE_DEPTH=8 -G WINDOW=1 -G SLOT_W=28 --blackboxed-module rk_ram_1r1w -f rtl/common.f -f dv/macros/macros.f build/equiv/gold/rtl/link/rk_rx_slot_queue.v
rename rk_rx_slot_queue rk_rx_slot_queue_response
read_slang -I rtl/include --top rk_rx_slot_queue -G DEPTH=64 -G STAGE_DEPTH=8 -G WINDOW=1 --blackboxed-module rk_ram_1r1w -f rtl/common.f -f dv/macros/macros.f build/equiv/gold/rtl/link/rk_rx_slot_queue.v
rename rk_rx_slot_queue rk_rx_slot_queue_snoop
read_slang -I rtl/include --top rk_rx_slot_queue -G DEPTH=256 -G STAGE_DEPTH=16 -G WINDOW=5 --blackboxed-module rk_ram_1r1w -f rtl/common.f -f dv/macros/macros.f build/equiv/gold/rtl/link/rk_rx_slot_queue.v
rename rk_rx_slot_queue rk_rx_slot_queue_data
read_verilog -sv -I rtl/include dv/mutants/equiv/rk_rx_slot_queue_shapes.v
hierarchy -check -top rk_rx_slot_queue_shapes
proc
memory_map
opt_clean

[gate]
read_slang -I rtl/include --top rk_rx_slot_queue -G DEPTH=256 -G STAGE_DEPTH=8 -G WINDOW=1 --blackboxed-module rk_ram_1r1w -f rtl/common.f -f dv/macros/macros.f rtl/link/rk_rx_slot_queue.v
rename rk_rx_slot_queue rk_rx_slot_queue_header
read_slang -I rtl/include --top rk_rx_slot_queue -G DEPTH=256 -G STAGE_DEPTH=8 -G WINDOW=1 -G SLOT_W=28 --blackboxed-module rk_ram_1r1w -f rtl/common.f -f dv/macros/macros.f rtl/link/rk_rx_slot_queue.v
rename rk_rx_slot_queue rk_rx_slot_queue_response
read_slang -I rtl/include --top rk_rx_slot_queue -G DEPTH=64 -G STAGE_DEPTH=8 -G WINDOW=1 --blackboxed-module rk_ram_1r1w -f rtl/common.f -f dv/macros/macros.f rtl/link/rk_rx_slot_queue.v
rename rk_rx_slot_queue rk_rx_slot_queue_snoop
read_slang -I rtl/include --top rk_rx_slot_queue -G DEPTH=256 -G STAGE_DEPTH=16 -G WINDOW=5 --blackboxed-module rk_ram_1r1w -f rtl/common.f -f dv/macros/macros.f rtl/link/rk_rx_slot_queue.v
rename rk_rx_slot_queue rk_rx_slot_queue_data
read_verilog -sv -I rtl/include dv/mutants/equiv/rk_rx_slot_queue_shapes.v
hierarchy -check -top rk_rx_slot_queue_shapes
proc
memory_map
opt_clean

[strategy sat]
use sat
depth 5
