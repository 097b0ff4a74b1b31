# whole-register loads and stores from reset, with vtype still vill

    .option norvc
    .text
    .globl _start
_start:
    # vill set: whole-register accesses still run
    la a0, src
    la a1, dst
    vl8re32.v v8, (a0)
    vs8r.v v8, (a1)

    # every group size and EEW
    la a2, src + 512
    vl1re8.v v1, (a2)
    la a2, src + 576
    vl2re16.v v2, (a2)
    la a2, src + 704
    vl4re64.v v4, (a2)
    la a2, src + 960
    vl8re16.v v16, (a2)
    la a2, src + 1472
    vl8re64.v v24, (a2)
    la a3, dst + 512
    vs1r.v v1, (a3)
    la a3, dst + 576
    vs2r.v v2, (a3)
    la a3, dst + 704
    vs4r.v v4, (a3)
    la a3, dst + 960
    vs8r.v v24, (a3)
    la a3, dst + 1472
    vs8r.v v16, (a3)

    # bases aligned to the element only
    la a2, src + 4
    vl1re32.v v3, (a2)
    la a2, src + 72
    vl2re64.v v6, (a2)
    la a2, src + 135
    vl1re8.v v7, (a2)
    la a3, dst + 1984 + 3
    vs1r.v v7, (a3)
    la a3, dst + 2048 + 12
    vs1r.v v3, (a3)
    la a3, dst + 2112 + 40
    vs2r.v v6, (a3)

    # a small vl does not shorten them
    vsetivli t0, 3, e8, m1, tu, mu
    la a2, src + 64 + 7
    vl2re8.v v10, (a2)
    la a3, dst + 2240 + 1
    vs2r.v v10, (a3)

    # nonzero vstart skips the leading elements
    csrwi vstart, 5
    vl4re32.v v12, (a0)
    csrwi vstart, 9
    la a3, dst + 2368
    vs2r.v v12, (a3)
    li t1, 63
    csrw vstart, t1
    la a3, dst + 2496
    vs1r.v v13, (a3)
    csrr t1, vstart

    # dump region and exit
    la a1, data_begin
    la a2, data_end
    sub a2, a2, a1
    li a0, 1
    li a7, 64
    ecall
    li a0, 0
    li a7, 93
    ecall

    .data
    .balign 64
data_begin:
src:
    .set index, 0
    .rept 256
    .dword (index * 0x9e3779b97f4a7c15 + 0x0123456789abcdef) & 0xffffffffffffffff
    .set index, index + 1
    .endr
dst:
    .set index, 0
    .rept 320
    .dword 0xa5a5a5a500000000 | index
    .set index, index + 1
    .endr
    .balign 64
data_end:
