#include "isa_test.h"

  TEST_BEGIN
  li t0, 1 << 13
  csrs mstatus, t0
  fscsr zero
  li a0, 0x3ff8000000000000
  fmv.d.x f1, a0
  fmv.x.d a1, f1
  CHECK a1, 0x3ff8000000000000
  li a0, 0x1234567887654321
  fmv.w.x f2, a0
  fmv.x.d a1, f2
  CHECK a1, 0xffffffff87654321
  fmv.x.w a2, f2
  CHECK a2, 0xffffffff87654321
  li a0, 0x4000000000000000
  fmv.d.x f3, a0
  li a0, 0xbff0000000000000
  fmv.d.x f4, a0
  fsgnj.d f5, f3, f4
  fmv.x.d a1, f5
  CHECK a1, 0xc000000000000000
  fsgnjn.d f5, f3, f4
  fmv.x.d a1, f5
  CHECK a1, 0x4000000000000000
  fsgnjx.d f5, f4, f4
  fmv.x.d a1, f5
  CHECK a1, 0x3ff0000000000000
  fneg.d f5, f3
  fabs.d f6, f5
  fmv.x.d a1, f6
  CHECK a1, 0x4000000000000000
  li a0, 0xffffffff40400000
  fmv.d.x f7, a0
  li a0, 0xffffffffbf000000
  fmv.d.x f8, a0
  fsgnj.s f9, f7, f8
  fmv.x.d a1, f9
  CHECK a1, 0xffffffffc0400000
  fsgnjx.s f9, f8, f8
  fmv.x.d a1, f9
  CHECK a1, 0xffffffff3f000000
  fsgnj.s f9, f3, f7
  fmv.x.d a1, f9
  CHECK a1, 0xffffffff7fc00000
  li a0, 0xfff0000000000000
  fmv.d.x f10, a0
  fclass.d a1, f10
  CHECK a1, 1
  li a0, 0xbff0000000000000
  fmv.d.x f10, a0
  fclass.d a1, f10
  CHECK a1, 2
  li a0, 0x8000000000000001
  fmv.d.x f10, a0
  fclass.d a1, f10
  CHECK a1, 4
  li a0, 0x8000000000000000
  fmv.d.x f10, a0
  fclass.d a1, f10
  CHECK a1, 8
  li a0, 0x0
  fmv.d.x f10, a0
  fclass.d a1, f10
  CHECK a1, 16
  li a0, 0x1
  fmv.d.x f10, a0
  fclass.d a1, f10
  CHECK a1, 32
  li a0, 0x3ff0000000000000
  fmv.d.x f10, a0
  fclass.d a1, f10
  CHECK a1, 64
  li a0, 0x7ff0000000000000
  fmv.d.x f10, a0
  fclass.d a1, f10
  CHECK a1, 128
  li a0, 0x7ff0000000000001
  fmv.d.x f10, a0
  fclass.d a1, f10
  CHECK a1, 256
  li a0, 0x7ff8000000000000
  fmv.d.x f10, a0
  fclass.d a1, f10
  CHECK a1, 512
  li a0, 0xffffffffff800000
  fmv.d.x f10, a0
  fclass.s a1, f10
  CHECK a1, 1
  li a0, 0xffffffffbf800000
  fmv.d.x f10, a0
  fclass.s a1, f10
  CHECK a1, 2
  li a0, 0xffffffff80000001
  fmv.d.x f10, a0
  fclass.s a1, f10
  CHECK a1, 4
  li a0, 0xffffffff80000000
  fmv.d.x f10, a0
  fclass.s a1, f10
  CHECK a1, 8
  li a0, 0xffffffff00000000
  fmv.d.x f10, a0
  fclass.s a1, f10
  CHECK a1, 16
  li a0, 0xffffffff00000001
  fmv.d.x f10, a0
  fclass.s a1, f10
  CHECK a1, 32
  li a0, 0xffffffff3f800000
  fmv.d.x f10, a0
  fclass.s a1, f10
  CHECK a1, 64
  li a0, 0xffffffff7f800000
  fmv.d.x f10, a0
  fclass.s a1, f10
  CHECK a1, 128
  li a0, 0xffffffff7f800001
  fmv.d.x f10, a0
  fclass.s a1, f10
  CHECK a1, 256
  li a0, 0xffffffff7fc00000
  fmv.d.x f10, a0
  fclass.s a1, f10
  CHECK a1, 512
  fclass.s a1, f3
  CHECK a1, 512
  la s0, fpdata
  fld f11, 0(s0)
  fmv.x.d a1, f11
  CHECK a1, 0x400a000000000000
  flw f12, 8(s0)
  fmv.x.d a1, f12
  CHECK a1, 0xffffffffc0f00000
  fsd f11, 16(s0)
  ld a1, 16(s0)
  CHECK a1, 0x400a000000000000
  fsw f12, 24(s0)
  lwu a1, 24(s0)
  CHECK a1, 0xc0f00000
  li a0, 0x3ff8000000000000
  fmv.d.x f1, a0
  li a0, 0x4002000000000000
  fmv.d.x f2, a0
  fadd.d f3, f1, f2
  fmv.x.d a1, f3
  CHECK a1, 0x400e000000000000
  fsub.d f3, f1, f2
  fmv.x.d a1, f3
  CHECK a1, 0xbfe8000000000000
  fmul.d f3, f1, f2
  fmv.x.d a1, f3
  CHECK a1, 0x400b000000000000
  fdiv.d f3, f2, f1
  fmv.x.d a1, f3
  CHECK a1, 0x3ff8000000000000
  fsqrt.d f3, f2
  fmv.x.d a1, f3
  CHECK a1, 0x3ff8000000000000
  fmadd.d f3, f1, f2, f1
  fmv.x.d a1, f3
  CHECK a1, 0x4013800000000000
  fnmsub.d f3, f1, f2, f1
  fmv.x.d a1, f3
  CHECK a1, 0xbffe000000000000
  fmsub.d f3, f1, f2, f1
  fmv.x.d a1, f3
  CHECK a1, 0x3ffe000000000000
  fnmadd.d f3, f1, f2, f1
  fmv.x.d a1, f3
  CHECK a1, 0xc013800000000000
  li a0, 0xffffffff3f000000
  fmv.d.x f20, a0
  li a0, 0xffffffff40400000
  fmv.d.x f21, a0
  fmadd.s f22, f20, f21, f21
  fmv.x.d a1, f22
  CHECK a1, 0xffffffff40900000
  fmin.d f3, f1, f2
  fmv.x.d a1, f3
  CHECK a1, 0x3ff8000000000000
  fmax.d f3, f1, f2
  fmv.x.d a1, f3
  CHECK a1, 0x4002000000000000
  feq.d a1, f1, f1
  CHECK a1, 1
  flt.d a1, f2, f1
  CHECK a1, 0
  fle.d a1, f1, f2
  CHECK a1, 1
  li a0, 0xffffffff3fc00000
  fmv.d.x f4, a0
  li a0, 0xffffffff40100000
  fmv.d.x f5, a0
  fadd.s f6, f4, f5
  fmv.x.d a1, f6
  CHECK a1, 0xffffffff40700000
  fcvt.s.d f6, f2
  fmv.x.d a1, f6
  CHECK a1, 0xffffffff40100000
  fcvt.d.s f6, f5
  fmv.x.d a1, f6
  CHECK a1, 0x4002000000000000
  li a0, -7
  fcvt.d.w f6, a0
  fmv.x.d a1, f6
  CHECK a1, 0xc01c000000000000
  li a0, 0xc004000000000000
  fmv.d.x f7, a0
  fcvt.l.d a1, f7, rne
  CHECK a1, 0xfffffffffffffffe
  fcvt.l.d a1, f7, rtz
  CHECK a1, 0xfffffffffffffffe
  fcvt.l.d a1, f7, rdn
  CHECK a1, 0xfffffffffffffffd
  fcvt.l.d a1, f7, rup
  CHECK a1, 0xfffffffffffffffe
  fcvt.l.d a1, f7, rmm
  CHECK a1, 0xfffffffffffffffd
  fcvt.wu.d a1, f7, rtz
  CHECK a1, 0
  fsrmi 2
  fcvt.w.d a1, f1
  CHECK a1, 1
  fsrmi 3
  fcvt.w.d a1, f1
  CHECK a1, 2
  fsrmi 0
  fsflags zero
  fcvt.w.d a1, f1
  frflags a2
  CHECK a2, 1
  fsflags zero
  fmv.d.x f8, zero
  fdiv.d f9, f1, f8
  frflags a2
  CHECK a2, 8
  fmv.x.d a1, f9
  CHECK a1, 0x7ff0000000000000
  fsflags zero
  fsqrt.d f9, f7
  frcsr a2
  CHECK a2, 16
  fmv.x.d a1, f9
  CHECK a1, 0x7ff8000000000000
  fadd.d f10, f1, f1
  fadd.d f10, f10, f1
  fmul.d f11, f10, f10
  fsd f11, 32(s0)
  ld a1, 32(s0)
  CHECK a1, 0x4034400000000000
  fadd.d f12, f1, f2
  fmul.d f13, f1, f2
  fsub.d f14, f2, f1
  fdiv.d f15, f1, f1
  fmv.x.d a1, f12
  fmv.x.d a2, f13
  fmv.x.d a3, f14
  fmv.x.d a4, f15
  CHECK a1, 0x400e000000000000
  CHECK a2, 0x400b000000000000
  CHECK a3, 0x3fe8000000000000
  CHECK a4, 0x3ff0000000000000
  j pass

  TEST_END

  .data
  .align 3
fpdata:
  .dword 0x400a000000000000
  .word 0xc0f00000
  .word 0
  .dword 0
  .dword 0
  .dword 0
