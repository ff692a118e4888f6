# m043: HOST_TRACKERS[0] to [1] in the filter top's unused-signal sink
#
# Run from the root of the mutant's copy, with the unchanged filter top under
# build/equiv/gold. The sink wire drives nothing, so the top is compared with
# its pipeline, recall table and walk as black boxes, at the loopback test's
# 64 entries and at full size.

[gold]
read_slang -I rtl/include --top rk_filter -G ENTRIES=64 --blackboxed-module rk_filter_pipe --blackboxed-module rk_recall_table --blackboxed-module rk_filter_walk -f rtl/common.f -f dv/macros/macros.f rtl/device/rk_filter_pipe.v rtl/device/rk_recall_table.v rtl/device/rk_filter_walk.v build/equiv/gold/rtl/device/rk_filter.v
rename rk_filter rk_filter_small
read_slang -I rtl/include --top rk_filter --blackboxed-module rk_filter_pipe --blackboxed-module rk_recall_table --blackboxed-module rk_filter_walk -f rtl/common.f -f dv/macros/macros.f rtl/device/rk_filter_pipe.v rtl/device/rk_recall_table.v rtl/device/rk_filter_walk.v build/equiv/gold/rtl/device/rk_filter.v
proc
memory_map
opt_clean

[gate]
read_slang -I rtl/include --top rk_filter -G ENTRIES=64 --blackboxed-module rk_filter_pipe --blackboxed-module rk_recall_table --blackboxed-module rk_filter_walk -f rtl/common.f -f dv/macros/macros.f rtl/device/rk_filter_pipe.v rtl/device/rk_recall_table.v rtl/device/rk_filter_walk.v rtl/device/rk_filter.v
rename rk_filter rk_filter_small
read_slang -I rtl/include --top rk_filter --blackboxed-module rk_filter_pipe --blackboxed-module rk_recall_table --blackboxed-module rk_filter_walk -f rtl/common.f -f dv/macros/macros.f rtl/device/rk_filter_pipe.v rtl/device/rk_recall_table.v rtl/device/rk_filter_walk.v rtl/device/rk_filter.v
proc
memory_map
opt_clean

[strategy sat]
use sat
depth 5
