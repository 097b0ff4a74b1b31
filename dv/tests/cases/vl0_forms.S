# every memory form with vl = 0 and with vstart >= vl: nothing is read or written

    .option norvc
    .text
    .globl _start

# One of each form, loads into v8 and stores from v24, index group v16
.macro FORMS base
    vle32.v v8, (\base)
    vse32.v v24, (\base)
    vle16ff.v v8, (\base)
    vlse32.v v8, (\base), t1
    vsse32.v v24, (\base), t1
    vlse64.v v8, (\base), x0
    vluxei8.v v8, (\base), v16
    vloxei16.v v8, (\base), v16
    vsuxei32.v v24, (\base), v16
    vsoxei64.v v24, (\base), v16
    vlseg3e32.v v8, (\base)
    vsseg2e32.v v24, (\base)
    vlseg4e16ff.v v8, (\base)
    vlsseg2e32.v v8, (\base), t1
    vssseg4e16.v v24, (\base), t1
    vluxseg2ei32.v v8, (\base), v16
    vloxseg3ei8.v v8, (\base), v16
    vsuxseg2ei16.v v24, (\base), v16
    vsoxseg4ei8.v v24, (\base), v16
    vle8.v v8, (\base), v0.t
    vlse16.v v8, (\base), t1, v0.t
    vsoxei32.v v24, (\base), v16, v0.t
.endm

.macro FORMS_VSTART base, vstart
    .irp insn, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19
    li t2, \vstart
    csrw vstart, t2
    FORM\insn \base
    .endr
.endm

.macro FORM1 base
    vle32.v v8, (\base)
.endm
.macro FORM2 base
    vse32.v v24, (\base)
.endm
.macro FORM3 base
    vle16ff.v v8, (\base)
.endm
.macro FORM4 base
    vlse32.v v8, (\base), t1
.endm
.macro FORM5 base
    vsse32.v v24, (\base), t1
.endm
.macro FORM6 base
    vluxei8.v v8, (\base), v16
.endm
.macro FORM7 base
    vloxei16.v v8, (\base), v16
.endm
.macro FORM8 base
    vsuxei32.v v24, (\base), v16
.endm
.macro FORM9 base
    vsoxei64.v v24, (\base), v16
.endm
.macro FORM10 base
    vlseg3e32.v v8, (\base)
.endm
.macro FORM11 base
    vsseg2e32.v v24, (\base)
.endm
.macro FORM12 base
    vlseg4e16ff.v v8, (\base)
.endm
.macro FORM13 base
    vlsseg2e32.v v8, (\base), t1
.endm
.macro FORM14 base
    vssseg4e16.v v24, (\base), t1
.endm
.macro FORM15 base
    vluxseg2ei32.v v8, (\base), v16
.endm
.macro FORM16 base
    vloxseg3ei8.v v8, (\base), v16
.endm
.macro FORM17 base
    vsuxseg2ei16.v v24, (\base), v16
.endm
.macro FORM18 base
    vsoxseg4ei8.v v24, (\base), v16, v0.t
.endm
.macro FORM19 base
    vlse16.v v8, (\base), t1, v0.t
.endm

_start:
    la s0, src
    la a0, fill
    vl8re64.v v8, (a0)
    vl8re64.v v16, (a0)
    vl8re64.v v24, (a0)
    la a0, masks
    vl1re8.v v0, (a0)
    li t1, 24

    # vl = 0, also with a base that no element could use
    vsetivli t0, 0, e32, m1, tu, mu
    FORMS s0
    addi a0, s0, 1
    FORMS a0

    # vstart equal to vl and above it
    vsetivli t0, 5, e32, m1, tu, mu
    FORMS_VSTART s0, 5
    FORMS_VSTART s0, 17
    vsetivli t0, 3, e16, mf2, tu, mu
    FORMS_VSTART s0, 3
    addi a0, s0, 3
    FORMS_VSTART a0, 4

    # vl = 0 kept by vsetvli x0, x0 after a zero AVL
    li a5, 0
    vsetvli t0, a5, e64, m1, tu, mu
    vsetvli x0, x0, e64, m1, tu, mu
    FORMS s0
    csrr t3, vl

    la a1, dump
    vs8r.v v8, (a1)
    addi a1, a1, 512
    vs8r.v v16, (a1)
    addi a1, a1, 512
    vs8r.v v24, (a1)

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
    .rept 512
    .dword 0xa5a5a5a500000000 | index
    .set index, index + 1
    .endr
fill:
    .set index, 0
    .rept 64
    .dword (index * 0x5851f42d4c957f2d + 0x14057b7ef767814f) & 0xffffffffffffffff
    .set index, index + 1
    .endr
masks:
    .dword 0x6db6db6dbbf7ddef, 0x123456789abcdef0, 0xf0f0f0f00ff00ff0, 0x8000000000000001
    .dword 0xfedcba9876543210, 0x5555aaaa5555aaaa, 0x0000ffffffff0000, 0xc3c3c3c33c3c3c3c
dump:
    .rept 192
    .dword 0
    .endr
    .balign 64
data_end:
