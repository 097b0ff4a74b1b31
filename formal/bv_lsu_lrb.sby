[tasks]
prove proof
prove_e8 proof
lrb_alloc fault
lrb_release fault
lrb_fill fault
lrb_row fault
lrb_err fault
lrb_idle fault
lrb_tail_wrap fault
lrb_head_wrap fault
lrb_abort_err fault
lrb_abort_fill fault

[options]
proof: mode prove
proof: depth 4
fault: mode bmc
fault: depth 14

[engines]
smtbmc bitwuzla

[script]
prove_e8: read_slang -G ENTRIES=8 --top bv_lsu_lrb_formal -DFORMAL fakeregfile_128x64.v bv_ram_1r1w.v bv_lsu_fifo.v bv_lsu_lrb.v bv_lsu_lrb_formal.sv
~prove_e8: read_slang --top bv_lsu_lrb_formal -DFORMAL fakeregfile_128x64.v bv_ram_1r1w.v bv_lsu_fifo.v bv_lsu_lrb.v bv_lsu_lrb_formal.sv
prep -top bv_lsu_lrb_formal
memory_map
opt -fast
lrb_alloc: chformal -assert -remove c:* c:lrb_alloc_order %d
lrb_release: chformal -assert -remove c:* c:lrb_release_order %d
lrb_fill: chformal -assert -remove c:* c:lrb_fill_live %d
lrb_row: chformal -assert -remove c:* c:lrb_data %d
lrb_err: chformal -assert -remove c:* c:lrb_off %d
lrb_idle: chformal -assert -remove c:* c:lrb_empty %d
lrb_tail_wrap: chformal -assert -remove c:* c:lrb_alloc_order %d
lrb_head_wrap: chformal -assert -remove c:* c:lrb_release_order %d
lrb_abort_err: chformal -assert -remove c:* c:lrb_off %d
lrb_abort_fill: chformal -assert -remove c:* c:lrb_abort %d

[files]
proof: rtl/lib/bv_ram_1r1w.v
rtl/lib/sim/fakeregfile_128x64.v
proof: rtl/lsu/bv_lsu_fifo.v
proof: rtl/lsu/bv_lsu_lrb.v
lrb_alloc: build/formal/faults/bv_lsu_lrb/lrb_alloc/bv_ram_1r1w.v
lrb_alloc: build/formal/faults/bv_lsu_lrb/lrb_alloc/bv_lsu_fifo.v
lrb_alloc: build/formal/faults/bv_lsu_lrb/lrb_alloc/bv_lsu_lrb.v
lrb_release: build/formal/faults/bv_lsu_lrb/lrb_release/bv_ram_1r1w.v
lrb_release: build/formal/faults/bv_lsu_lrb/lrb_release/bv_lsu_fifo.v
lrb_release: build/formal/faults/bv_lsu_lrb/lrb_release/bv_lsu_lrb.v
lrb_fill: build/formal/faults/bv_lsu_lrb/lrb_fill/bv_ram_1r1w.v
lrb_fill: build/formal/faults/bv_lsu_lrb/lrb_fill/bv_lsu_fifo.v
lrb_fill: build/formal/faults/bv_lsu_lrb/lrb_fill/bv_lsu_lrb.v
lrb_row: build/formal/faults/bv_lsu_lrb/lrb_row/bv_ram_1r1w.v
lrb_row: build/formal/faults/bv_lsu_lrb/lrb_row/bv_lsu_fifo.v
lrb_row: build/formal/faults/bv_lsu_lrb/lrb_row/bv_lsu_lrb.v
lrb_err: build/formal/faults/bv_lsu_lrb/lrb_err/bv_ram_1r1w.v
lrb_err: build/formal/faults/bv_lsu_lrb/lrb_err/bv_lsu_fifo.v
lrb_err: build/formal/faults/bv_lsu_lrb/lrb_err/bv_lsu_lrb.v
lrb_idle: build/formal/faults/bv_lsu_lrb/lrb_idle/bv_ram_1r1w.v
lrb_idle: build/formal/faults/bv_lsu_lrb/lrb_idle/bv_lsu_fifo.v
lrb_idle: build/formal/faults/bv_lsu_lrb/lrb_idle/bv_lsu_lrb.v
lrb_tail_wrap: build/formal/faults/bv_lsu_lrb/lrb_tail_wrap/bv_ram_1r1w.v
lrb_tail_wrap: build/formal/faults/bv_lsu_lrb/lrb_tail_wrap/bv_lsu_fifo.v
lrb_tail_wrap: build/formal/faults/bv_lsu_lrb/lrb_tail_wrap/bv_lsu_lrb.v
lrb_head_wrap: build/formal/faults/bv_lsu_lrb/lrb_head_wrap/bv_ram_1r1w.v
lrb_head_wrap: build/formal/faults/bv_lsu_lrb/lrb_head_wrap/bv_lsu_fifo.v
lrb_head_wrap: build/formal/faults/bv_lsu_lrb/lrb_head_wrap/bv_lsu_lrb.v
lrb_abort_err: build/formal/faults/bv_lsu_lrb/lrb_abort_err/bv_ram_1r1w.v
lrb_abort_err: build/formal/faults/bv_lsu_lrb/lrb_abort_err/bv_lsu_fifo.v
lrb_abort_err: build/formal/faults/bv_lsu_lrb/lrb_abort_err/bv_lsu_lrb.v
lrb_abort_fill: build/formal/faults/bv_lsu_lrb/lrb_abort_fill/bv_ram_1r1w.v
lrb_abort_fill: build/formal/faults/bv_lsu_lrb/lrb_abort_fill/bv_lsu_fifo.v
lrb_abort_fill: build/formal/faults/bv_lsu_lrb/lrb_abort_fill/bv_lsu_lrb.v
formal/bv_lsu_lrb_formal.sv
