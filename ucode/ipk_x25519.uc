; =============================================================================
; ipk_x25519.uc : X25519 ladder with blinding and output check
; =============================================================================

.scope x25519 smax=4

; -----------------------------------------------------------------------------
; Registers
; -----------------------------------------------------------------------------
; XP and ZP hold the ladder pair. Entry 0 is the doubled point of the last
; step and entry 1 the sum, so the pair is read through the swap bit.
.table   XP 2
.table   ZP 2
.reg     XU A24 MP
.reg     SA SB SC SD AA BB DA CB EE SS TT XPROD

; -----------------------------------------------------------------------------
; X25519
; -----------------------------------------------------------------------------
x25519:
        load    d=SA kind=N
        load    d=SB kind=N
        rand    d=SC len=1
        rand    d=SD len=1
        exec
        xconst  d=N imm=P25519 len=S3
        call    prep

        ; clamp k, clear bit 255 of u and reduce u below p
        xconst  d=AA imm=SCALAR_MASK len=S3
        xconst  d=BB imm=SCALAR_TOP len=S3
        xconst  d=DA imm=U_MASK len=S3
        xconst  d=MP imm=P25519_SHIFTED len=S3
        and     d=SA a=SA b=AA len=S3
        or      d=SA a=SA b=BB len=S3
        and     d=SB a=SB b=DA len=S3
        csub    d=SS a=SB c=N len=S3
        copy    d=X1 a=SS len=S3

        ; An odd lambda is never zero mod p.
        or      d=SD a=SD b=ONE len=1

        ; Montgomery forms of u, a24, A and lambda
        xconst  d=AA imm=A24 len=S3
        xconst  d=BB imm=A25519 len=S3
        mm      d=XU a=SS b=R2 more=1
        mm      d=A24 a=R2 b=AA more=1
        mm      d=CB a=BB b=R2 more=1
        mm      d=DA a=R2 b=SD

        ; v = u^3 + A u^2 + u
        add     d=TT a=XU b=CB len=S3
        mm      d=EE a=R2 b=ONE more=1
        mm      d=BB a=XU b=TT
        add     d=TT a=BB b=EE len=S3
        mm      d=T[0] a=XU b=TT

        ; Euler's criterion, v^((p-1)/2) = v^(2^254 - 10)
        call    x_chain
        mm      d=ACC1 a=T[14] b=T[14]
        mm      d=ACC0 a=ACC1 b=ACC1
        ldc     c1 imm 1
        call    x_square_pairs
        mm      d=ACC1 a=ACC0 b=T[15]
        mmx     d=ACC2 a=ACC1 b=ONE

        ; A disturbed power chain leaves a symbol other than 0, 1 or p-1. K
        ; keeps a validity word for the final check.
        sub     d=TT a=ACC2 b=ONE len=S
        add     d=SS a=ACC2 b=ONE len=S
        sub     d=SS a=SS b=N len=S
        setw    d=K imm=0 len=1
        iszero  a=ACC2 len=S
        sel     d=K a=ONE b=K len=1
        iszero  a=TT len=S
        sel     d=K a=ONE b=K len=1
        iszero  a=SS len=S
        sel     d=K a=ONE b=K len=1

        ; The symbol is 0, 1 or p-1. Below 2 the point is on the curve (or is
        ; (0,0)) and h = 8l, otherwise on the twist and h = 8l'. With 4l' a
        ; scalar just off 4l' and an odd t would double a ladder point into
        ; T, the point of order 2.
        setw    d=EE imm=2 len=S3
        xconst  d=AA imm=ORDER_CURVE len=S3
        xconst  d=BB imm=ORDER_TWIST len=S3
        add     d=CB a=BB b=BB len=S3
        cmplt   a=ACC2 b=EE len=S
        sel     d=CB a=AA b=CB len=S

        ; k + t h, then its Gray code, so that bit i gives the swap
        ; k_i xor k_(i+1). HALVE adds nothing because k + t h is even.
        mul     d=TT a=SC b=CB rows=1 len=S
        add     d=X0 a=SA b=TT len=S1
        halve   d=CB a=X0 c=N len=S1
        xor     d=X0 a=X0 b=CB len=S1

        ; start pair (lambda : 0) and (u lambda : lambda)
        copy    d=XP[0] a=DA len=S3
        copy    d=XPROD a=DA len=S3
        setw    d=ZP[0] imm=0 len=S3
        copy    d=ZP[1] a=DA len=S3
        mm      d=XP[1] a=XU b=DA

        ; Every step shifts the Gray code left by one, and the carry is the
        ; swap bit of the next step.
        add     d=X0 a=X0 b=X0 len=S1
        ldswap
        ldc     c0 imm 320
x25519_step:
        add     d=SA a=XP[swap] b=ZP[swap] len=S3
        subadd  d=SB a=XP[swap] b=ZP[swap] c=MP len=S3
        add     d=SC a=XP[~swap] b=ZP[~swap] len=S3
        subadd  d=SD a=XP[~swap] b=ZP[~swap] c=MP len=S3
        mm      d=AA a=SA b=SA more=1
        mm      d=BB a=SB b=SB more=1
        mm      d=DA a=SD b=SA more=1
        mm      d=CB a=SC b=SB
        subadd  d=EE a=AA b=BB c=MP len=S3
        add     d=SS a=DA b=CB len=S3
        subadd  d=TT a=DA b=CB c=MP len=S3
        mm      d=SD a=TT b=TT more=1
        mm      d=SC a=A24 b=EE
        mm      d=XP[0] a=AA b=BB more=1
        mm      d=ZP[1] a=XU b=SD
        add     d=SA a=AA b=SC len=S3
        add     d=X0 a=X0 b=X0 len=S1
        mm      d=ZP[0] a=EE b=SA more=1
        mm      d=XP[1] a=SS b=SS

        ; The doubled X values are multiplied up so that a doubled point of
        ; order 2 is seen at the end. A fault that makes X = Z restarts the
        ; ladder through such a point, on a pair that the relation accepts.
        mm      d=XPROD a=XPROD b=XP[0]
        ldswap
        djnz    c0 x25519_step

        ; The blinded scalar is even, so the last step leaves kP in entry 0
        ; and (k+1)P in entry 1 without a final swap.

        ; 1/Z2 = Z2^(2^255 - 21)
        copy    d=T[0] a=ZP[0] len=S3
        call    x_chain
        mm      d=ACC0 a=T[14] b=T[14]
        ldc     c1 imm 2
        call    x_square_pairs
        mm      d=T[16] a=ACC0 b=T[5]

        ; x(kP), 2A and u in Montgomery form. The check takes u afresh from
        ; region X1, so that a fault in XU is not repeated in both.
        xconst  d=T[17] imm=A25519 len=S3
        add     d=T[17] a=T[17] b=T[17] len=S3
        mm      d=T[18] a=XP[0] b=T[16]
        mm      d=T[19] a=T[17] b=R2
        mm      d=T[15] a=X1 b=R2

        ; x-only relation of kP, (k+1)P and P:
        ; (u Z2 - X2)^2 X3^2 + (u X2 - Z2)^2 Z3^2
        ;   - 2 [(u X2 + Z2)(u Z2 + X2) + 2A u X2 Z2] X3 Z3 = 0
        mm      d=T[20] a=T[15] b=ZP[0]
        mm      d=T[21] a=T[15] b=XP[0]
        mm      d=T[22] a=XP[0] b=ZP[0]
        mm      d=T[23] a=XP[1] b=ZP[1]
        subadd  d=T[24] a=T[20] b=XP[0] c=MP len=S3
        subadd  d=T[25] a=T[21] b=ZP[0] c=MP len=S3
        add     d=T[26] a=T[21] b=ZP[0] len=S3
        add     d=T[27] a=T[20] b=XP[0] len=S3
        mm      d=T[28] a=T[24] b=XP[1]
        mm      d=T[29] a=T[25] b=ZP[1]
        mm      d=T[30] a=T[26] b=T[27]
        mm      d=T[31] a=T[15] b=T[22]
        mm      d=AA a=T[28] b=T[28]
        mm      d=BB a=T[29] b=T[29]
        mm      d=DA a=T[31] b=T[19]
        add     d=EE a=T[30] b=DA len=S3
        add     d=SS a=EE b=EE len=S3
        mm      d=TT a=SS b=T[23]
        add     d=SA a=AA b=BB len=S3
        subadd  d=SB a=SA b=TT c=MP len=S3

        ; canonical values
        mmx     d=SC a=XP[0] b=ONE
        mmx     d=SD a=ZP[0] b=ONE
        mmx     d=ACC0 a=XP[1] b=ONE
        mmx     d=ACC1 a=ZP[1] b=ONE
        mmx     d=ACC2 a=SB b=ONE
        mmx     d=RES a=T[18] b=ONE
        mmx     d=CB a=XPROD b=ONE

        ; The inversion and the result are checked by x Z2 = X2, or by x = 0
        ; where Z2 is 0.
        mm      d=T[16] a=RES b=ZP[0]
        mmx     d=T[17] a=T[16] b=ONE
        mmx     d=T[19] a=SC b=ONE

        ; Fault unless both points are proper, (X, Z) not (0, 0), the
        ; relation holds, the symbol was valid and the result matches. Flags
        ; are kept as words to avoid branching.
        setw    d=A24 imm=0 len=S3
        iszero  a=SC len=S
        sel     d=B a=ONE b=A24 len=1
        iszero  a=SD len=S
        sel     d=B a=B b=A24 len=1
        iszero  a=ACC0 len=S
        sel     d=C a=ONE b=A24 len=1
        iszero  a=ACC1 len=S
        sel     d=C a=C b=A24 len=1
        iszero  a=ACC2 len=S
        sel     d=B a=B b=ONE len=1
        iszero  a=C len=1
        sel     d=B a=B b=ONE len=1
        iszero  a=K len=1
        sel     d=B a=ONE b=B len=1

        ; A doubled X of 0 is a fault unless kP is at infinity, which is the
        ; case for every point of small order.
        iszero  a=CB len=S
        sel     d=C a=ONE b=A24 len=1
        iszero  a=SD len=S
        sel     d=C a=A24 b=C len=1
        iszero  a=C len=1
        sel     d=B a=B b=ONE len=1

        ; x Z2 = X2, or x = 0 where Z2 is 0
        sub     d=T[20] a=T[17] b=T[19] len=S
        iszero  a=RES len=S
        sel     d=T[21] a=ONE b=A24 len=1
        iszero  a=T[20] len=S
        sel     d=T[22] a=ONE b=A24 len=1
        iszero  a=SD len=S
        sel     d=T[22] a=T[21] b=T[22] len=1
        iszero  a=T[22] len=1
        sel     d=B a=ONE b=B len=1

        ; u = 0 gives zero without the check, because the sum formula then
        ; degenerates to (0 : 0).
        iszero  a=X1 len=S
        sel     d=B a=A24 b=B len=1
        sel     d=ACC0 a=A24 b=RES len=S
        iszero  a=B len=1
        jnf     x25519_fault
        store   d=ACC0 kind=N
        end     OK

x25519_fault:
        end     FAULT

; -----------------------------------------------------------------------------
; Power chain
; -----------------------------------------------------------------------------
; Takes z in T[0] and leaves z^2, z^9, z^11, z^6 and z^(2^250 - 1) in T[1],
; T[4], T[5], T[15] and T[14].
x_chain:
        mm      d=T[1] a=T[0] b=T[0]
        mm      d=T[2] a=T[1] b=T[1]
        mm      d=T[3] a=T[2] b=T[2]
        mm      d=T[4] a=T[3] b=T[0]
        mm      d=T[5] a=T[4] b=T[1]
        mm      d=T[15] a=T[2] b=T[1]
        mm      d=T[6] a=T[5] b=T[5]
        mm      d=T[7] a=T[6] b=T[4]

        ; z^(2^10 - 1)
        mm      d=ACC0 a=T[7] b=T[7]
        ldc     c1 imm 2
        call    x_square_pairs
        mm      d=T[8] a=ACC0 b=T[7]

        ; z^(2^20 - 1)
        mm      d=ACC1 a=T[8] b=T[8]
        mm      d=ACC0 a=ACC1 b=ACC1
        ldc     c1 imm 4
        call    x_square_pairs
        mm      d=T[9] a=ACC0 b=T[8]

        ; z^(2^40 - 1)
        mm      d=ACC1 a=T[9] b=T[9]
        mm      d=ACC0 a=ACC1 b=ACC1
        ldc     c1 imm 9
        call    x_square_pairs
        mm      d=T[10] a=ACC0 b=T[9]

        ; z^(2^50 - 1)
        mm      d=ACC1 a=T[10] b=T[10]
        mm      d=ACC0 a=ACC1 b=ACC1
        ldc     c1 imm 4
        call    x_square_pairs
        mm      d=T[11] a=ACC0 b=T[8]

        ; z^(2^100 - 1)
        mm      d=ACC1 a=T[11] b=T[11]
        mm      d=ACC0 a=ACC1 b=ACC1
        ldc     c1 imm 24
        call    x_square_pairs
        mm      d=T[12] a=ACC0 b=T[11]

        ; z^(2^200 - 1)
        mm      d=ACC1 a=T[12] b=T[12]
        mm      d=ACC0 a=ACC1 b=ACC1
        ldc     c1 imm 49
        call    x_square_pairs
        mm      d=T[13] a=ACC0 b=T[12]

        ; z^(2^250 - 1)
        mm      d=ACC1 a=T[13] b=T[13]
        mm      d=ACC0 a=ACC1 b=ACC1
        ldc     c1 imm 24
        call    x_square_pairs
        mm      d=T[14] a=ACC0 b=T[11]
        ret

; Squares ACC0 2 x c1 times
x_square_pairs:
        mm      d=ACC1 a=ACC0 b=ACC0
        mm      d=ACC0 a=ACC1 b=ACC1
        djnz    c1 x_square_pairs
        ret

.endscope
