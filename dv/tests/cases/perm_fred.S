# FP reductions at FP16, FP32 and FP64 in every rounding mode, masked, widening, with flags

    .option norvc

    # v8 restored from fill, vd = v8 from vs2 = v16 and vs1 = v24, v8 stored at s0, then
    # the flags are read and cleared so that each reduction's flags are checked alone
    .macro fred op, sew, lmul, avl, mask=u
    vl1re8.v v8, (s2)
    li t1, \avl
    vsetvli t0, t1, \sew, \lmul, tu, mu
    .ifc \mask,m
    \op v8, v16, v24, v0.t
    .else
    \op v8, v16, v24
    .endif
    vs1r.v v8, (s0)
    addi s0, s0, 64
    fsflags t3, zero
    .endm

    # Ordered sum, min and max on any data; the unordered sum only on exact data below
    .macro ordered_set sew, lmul, avl
    .irp op, vfredosum.vs, vfredmin.vs, vfredmax.vs
    fred \op, \sew, \lmul, \avl
    fred \op, \sew, \lmul, \avl, m
    .endr
    .endm

    .macro sources data, scalar
    la a0, \data
    vl8re8.v v16, (a0)
    la a0, \scalar
    vl1re8.v v24, (a0)
    .endm

    .text
    .globl _start
_start:
    la s0, out
    la s2, fill
    la a0, masks
    vl1re8.v v0, (a0)

    # Normal values with a wide exponent spread, in each rounding mode
    .irp mode, 0, 1, 2, 3, 4
    fsrmi \mode
    sources norm16, scalar16
    ordered_set e16, mf4, 8
    ordered_set e16, m1, 32
    ordered_set e16, m8, 255
    fred vfwredosum.vs, e16, m2, 64
    fred vfwredosum.vs, e16, m8, 256, m
    sources norm32, scalar32
    ordered_set e32, mf2, 8
    ordered_set e32, m2, 29
    ordered_set e32, m8, 128
    fred vfwredosum.vs, e32, m1, 16, m
    fred vfwredosum.vs, e32, m8, 128
    sources norm64, scalar64
    ordered_set e64, m1, 7
    ordered_set e64, m8, 64
    .endr

    # Dense specials over short lengths: NaNs, infinities, zeros, subnormals
    .irp mode, 0, 2
    fsrmi \mode
    .irp offset, 0, 10, 24, 38
    sources special16 + 2 * \offset, scalar16
    ordered_set e16, m1, 9
    fred vfwredosum.vs, e16, m1, 9
    fred vfwredosum.vs, e16, m1, 9, m
    sources special32 + 4 * \offset, scalar32
    ordered_set e32, m1, 9
    fred vfwredosum.vs, e32, m1, 9
    fred vfwredosum.vs, e32, m1, 9, m
    sources special64 + 8 * \offset, scalar64
    ordered_set e64, m1, 7
    .endr
    .endr

    # Unordered sums on small integers, where every order gives one result and no flags
    .irp mode, 0, 2, 3
    fsrmi \mode
    sources exact16, scalar16
    .irp op, vfredusum.vs, vfwredusum.vs
    fred \op, e16, mf2, 16
    fred \op, e16, m1, 32, m
    fred \op, e16, m8, 256
    fred \op, e16, m8, 256, m
    .endr
    sources exact32, scalar32
    .irp op, vfredusum.vs, vfwredusum.vs
    fred \op, e32, mf2, 5
    fred \op, e32, m4, 64, m
    fred \op, e32, m8, 128
    .endr
    sources exact64, scalar64
    fred vfredusum.vs, e64, m1, 8
    fred vfredusum.vs, e64, m8, 64, m
    .endr

    # vl = 0 writes nothing and raises nothing, even with a signaling NaN in vs1
    fsrmi 0
    sources special32, snan_scalar
    fred vfredosum.vs, e32, m1, 0
    fred vfredusum.vs, e32, m1, 0
    fred vfwredosum.vs, e16, m1, 0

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
fill:
    .set i, 0
    .rept 64
    .byte 0xa0 ^ i
    .set i, i + 1
    .endr

    # A hash of the index gives sign, exponent offset and mantissa
norm16:
    .set i, 0
    .rept 256
    .set h, ((i * 0x9e3779b1) ^ ((i >> 3) * 0x85ebca6b)) & 0xffffffff
    .hword ((h >> 31) << 15) | ((15 + ((h >> 20) % 13) - 6) << 10) | (h & 0x3ff)
    .set i, i + 1
    .endr
norm32:
    .set i, 0
    .rept 128
    .set h, ((i * 0x9e3779b1) ^ ((i >> 3) * 0x85ebca6b)) & 0xffffffff
    .word ((h >> 31) << 31) | ((127 + ((h >> 20) % 41) - 20) << 23) | (h & 0x7fffff)
    .set i, i + 1
    .endr
norm64:
    .set i, 0
    .rept 64
    .set h, ((i * 0x9e3779b1) ^ ((i >> 3) * 0x85ebca6b)) & 0xffffffff
    .dword ((h >> 31) << 63) | ((1023 + ((h >> 20) % 121) - 60) << 52) | ((h * 0x2545f491) & 0xfffffffffffff)
    .set i, i + 1
    .endr

    # Specials in a cycle of 11 so that short windows see different mixes
    .macro special_value kind, index, qnan, snan, inf, one, tiny, sign
    .set k, (\index) % 11
    .set s, (((\index) * 7) >> 2) & 1
    .if k == 0
    \kind \qnan
    .elseif k == 1
    \kind \snan
    .elseif k == 2
    \kind \inf
    .elseif k == 3
    \kind \inf | \sign
    .elseif k == 4
    \kind \sign * s
    .elseif k == 5
    \kind \tiny | (\sign * s)
    .elseif k == 6
    \kind \one | (\sign * s)
    .elseif k == 7
    \kind \sign | 0
    .elseif k == 8
    \kind (\inf - 1) | (\sign * s)
    .elseif k == 9
    \kind \one
    .else
    \kind \qnan | 0x5
    .endif
    .endm
special16:
    .set i, 0
    .rept 64
    special_value .hword, i, 0x7e00, 0x7d00, 0x7c00, 0x3c00, 0x0001, 0x8000
    .set i, i + 1
    .endr
special32:
    .set i, 0
    .rept 64
    special_value .word, i, 0x7fc00000, 0x7fa00000, 0x7f800000, 0x3f800000, 0x00000001, 0x80000000
    .set i, i + 1
    .endr
special64:
    .set i, 0
    .rept 64
    special_value .dword, i, 0x7ff8000000000000, 0x7ff4000000000000, 0x7ff0000000000000, 0x3ff0000000000000, 0x1, 0x8000000000000000
    .set i, i + 1
    .endr

    # Integers from -3 to 3 with both zeros
    .macro exact_table kind, count, one, two, three, sign
    .set i, 0
    .rept \count
    .set k, (i * 5 + (i >> 4)) % 7
    .set s, ((i * 3) >> 1) & 1
    .if k == 0
    \kind \sign * s
    .elseif k == 1 || k == 4
    \kind \one | (\sign * s)
    .elseif k == 2 || k == 5
    \kind \two | (\sign * s)
    .else
    \kind \three | (\sign * s)
    .endif
    .set i, i + 1
    .endr
    .endm
exact16:
    exact_table .hword, 256, 0x3c00, 0x4000, 0x4200, 0x8000
exact32:
    exact_table .word, 128, 0x3f800000, 0x40000000, 0x40400000, 0x80000000
exact64:
    exact_table .dword, 64, 0x3ff0000000000000, 0x4000000000000000, 0x4008000000000000, 0x8000000000000000

    # vs1[0] at SEW and at 2 x SEW
scalar16:
    .dword 0x40404000bfe0c100, 0, 0, 0, 0, 0, 0, 0
scalar32:
    .dword 0xbff8000040200000, 0, 0, 0, 0, 0, 0, 0
scalar64:
    .dword 0x4014000000000000, 0, 0, 0, 0, 0, 0, 0
snan_scalar:
    .dword 0x7ff400007fa07d00, 0, 0, 0, 0, 0, 0, 0
masks:
    .set i, 0
    .rept 64
    .byte ((i * 0x9d + 0x3b) ^ (i >> 1)) & 0xff
    .set i, i + 1
    .endr
    .balign 64
out:
    .space 64 * 560
    .balign 64
data_end:
