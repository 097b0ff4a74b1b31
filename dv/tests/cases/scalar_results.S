# scalar results of vmv.x.s, vcpop.m, vfirst.m and vfmv.f.s, with vl 0 and masks

    .option norvc
    .text
    .globl _start
_start:
    la s0, results
    la a0, masks
    li t1, 512
    vsetvli t0, t1, e8, m8, ta, ma
    vlm.v v1, (a0)
    addi a1, a0, 64
    vlm.v v2, (a1)
    addi a1, a0, 128
    vlm.v v0, (a1)
    la a2, elements
    vl1re64.v v8, (a2)

    # vcpop.m and vfirst.m over lengths, unmasked and masked
    .irp avl, 512, 511, 100, 9, 1, 0
    li t1, \avl
    vsetvli t0, t1, e8, m8, ta, ma
    vcpop.m t2, v1
    vfirst.m t3, v1
    vcpop.m t4, v2, v0.t
    vfirst.m t5, v2, v0.t
    sd t2, 0(s0)
    sd t3, 8(s0)
    sd t4, 16(s0)
    sd t5, 24(s0)
    addi s0, s0, 32
    .endr

    # vmv.x.s sign-extends element 0 at every SEW, also with vl 0
    .irp sew, e8, e16, e32, e64
    vsetivli t0, 1, \sew, m1, ta, ma
    vmv.x.s t2, v8
    vsetivli t0, 0, \sew, m1, ta, ma
    vmv.x.s t3, v8
    sd t2, 0(s0)
    sd t3, 8(s0)
    addi s0, s0, 16
    .endr

    # vfmv.f.s boxes FP16 and FP32 values
    .irp sew, e16, e32, e64
    vsetivli t0, 4, \sew, m1, ta, ma
    vfmv.f.s fa0, v8
    fsd fa0, 0(s0)
    addi s0, s0, 8
    .endr

    # vmv.s.x then read back, vl 0 leaves the register
    li t1, -5
    vsetivli t0, 3, e16, m1, tu, mu
    vmv.s.x v9, t1
    vmv.x.s t2, v9
    vsetivli t0, 0, e32, m1, tu, mu
    vmv.s.x v9, t1
    vmv.x.s t3, v9
    sd t2, 0(s0)
    sd t3, 8(s0)
    vs1r.v v9, (s0)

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
masks:
    # sparse, dense and leading-zero masks, then v0
    .zero 12
    .byte 0x80
    .zero 51
    .set index, 0
    .rept 64
    .byte ((index * 0x3b) ^ 0x5d) & 0xff
    .set index, index + 1
    .endr
    .rept 64
    .byte 0xf0
    .endr
elements:
    .dword 0xbeef81828384c5f3, 0x123456789abcdef0, 0x3c003f8000000000, 0x7ff8000000000001
    .zero 32
results:
    .zero 512
    .balign 64
data_end:
