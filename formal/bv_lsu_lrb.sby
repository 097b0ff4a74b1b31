[tasks]
prove
lrb_alloc fault
lrb_release fault
lrb_fill fault
lrb_row fault
lrb_err fault
lrb_idle fault

[options]
mode bmc
prove: depth 10
fault: depth 9

[engines]
prove: smtbmc bitwuzla
fault: smtbmc --keep-going yices

[script]
read_slang --top bv_lsu_lrb_formal -DFORMAL fakeregfile_128x64.v bv_ram_1r1w.v bv_lsu_fifo.v bv_lsu_lrb.v bv_lsu_lrb_formal.sv
prep -top bv_lsu_lrb_formal

[files]
prove: rtl/lib/bv_ram_1r1w.v
rtl/lib/sim/fakeregfile_128x64.v
prove: rtl/lsu/bv_lsu_fifo.v
prove: rtl/lsu/bv_lsu_lrb.v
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
formal/bv_lsu_lrb_formal.sv
