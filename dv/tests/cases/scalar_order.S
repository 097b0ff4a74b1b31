# scalar loads and stores of every size ordered against vector accesses to the same bytes

    .text
    .globl _start
_start:
    la s0, buf
    li t1, 64
    vsetvli t0, t1, e32, m4, ta, ma

    # vector store, then scalar loads of the stored bytes feed the next vector op
    vle32.v v4, (s0)
    vfsgnjn.vv v4, v4, v4
    vse32.v v4, (s0)
    lw t2, 4(s0)
    ld t3, 8(s0)
    vsetvli t0, t2, e8, m1, tu, mu
    vse8.v v4, (s0)

    # scalar stores of every size, compressed ones too, then a vector load of them
    li t4, 0x1122334455667788
    sb t4, 256(s0)
    sh t4, 258(s0)
    sw t4, 260(s0)
    sd t4, 264(s0)
    mv a4, t4
    li a5, -2
    c.sw a5, 0(s0)
    c.sd a4, 8(s0)
    fmv.d.x fa5, t4
    fsw fa5, 272(s0)
    fsd fa5, 280(s0)
    c.fsd fa5, 16(s0)
    mv s1, sp
    la sp, buf + 384
    c.sdsp t4, 0(sp)
    c.swsp t4, 8(sp)
    mv sp, s1
    li t1, 64
    vsetvli t0, t1, e64, m8, ta, ma
    addi a0, s0, 256
    vle64.v v8, (a0)

    # vector load, then a scalar store over the loaded bytes
    sd zero, 256(s0)
    sd zero, 264(s0)
    addi a0, s0, 512
    vse64.v v8, (a0)

    # vector load and a scalar load of the same bytes, no store between
    vle64.v v16, (s0)
    ld t5, 0(s0)
    vsetvli t0, zero, e64, m1, ta, ma
    fmv.d.x ft0, t5
    vfsgnjx.vf v16, v16, ft0
    vs1r.v v16, (a0)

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
buf:
    .set index, 0
    .rept 128
    .dword 0x0101010101010101 * (index & 0x1f) + 0x0004000300020001
    .set index, index + 1
    .endr
    .balign 64
data_end:
