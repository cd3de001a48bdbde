; =============================================================================
; ipk_rsa.uc : RSA CRT, modular inverse and RSA slot preparation
; =============================================================================

; -----------------------------------------------------------------------------
; Registers
; -----------------------------------------------------------------------------
; The CRT programs run at the half length h and keep p in N, its n0' in N0,
; its N^ in NH and its R^2 in R2, so the shared routines serve the p side.
; Full-length values live in the regions. X1 holds the message and later the
; signature, X0 holds N and later sq, and e sits at X0+S2 of the full
; length. The scope limit is checked at h, because the stride of these jobs
; follows h.
.scope rsa smax=32
.reg     Q Q0 QH R2Q XP XQ AQ0 AQ1 AQ2 MP MQ QINV WRP WRQ DIFF
.table   TQ 32 smax=16

; -----------------------------------------------------------------------------
; RSA_CRT
; -----------------------------------------------------------------------------
; For L from 130 to 256 bytes the p table is T and the q table TQ, with
; five-bit windows. At other sizes T[0..15] is the p table and T[16..31] the
; q table, because four-bit windows cost fewer products below and TQ does
; not fit above. Until the tables are built, T[14], T[15], T[30] and T[31]
; hold the four blinding factors.
rsa_crt:
        jflag   0 rsa_crt_slot

        ; inline key
        load    d=X1 kind=N
        sets    half
        load    d=N    kind=HALF
        load    d=Q    kind=HALF
        load    d=XP   kind=HALF
        load    d=XQ   kind=HALF
        load    d=QINV kind=HALF
        sets    full
        load    d=X0+S2 kind=E
        call    crt_rand
        exec
        call    crt_check
        call    crt_derive
        jmp     crt_run

        ; slot key with its prepared R^2 constants
rsa_crt_slot:
        load    d=X1 kind=N
        sets    half
        key     d=N    offset=0   len=S
        key     d=Q    offset=32  len=S
        key     d=XP   offset=64  len=S
        key     d=XQ   offset=96  len=S
        key     d=QINV offset=128 len=S
        key     d=R2   offset=192 len=S
        key     d=R2Q  offset=224 len=S
        sets    full
        key     d=X0+S2 offset=160 len=1
        call    crt_rand
        exec
        call    crt_check
        call    crt_const

crt_run:
        ; m = c0 + c1 W with W = 2^(64(h+2)) in B. MM forms c1 R, W R and
        ; c0 R, and then c1 W R, all redundant. W R stays in WRP and WRQ
        ; until the check.
        setw    d=B+S2 imm=1 len=1
        copy    d=C a=X1    len=S2
        copy    d=K a=X1+S2 len=S
        mm      d=ACC1 a=K b=R2
        mm      d=WRP  a=B b=R2
        mm      d=AQ1  a=K b=R2Q mod=2
        mm      d=WRQ  a=B b=R2Q mod=2
        mm      d=ACC0 a=C b=R2
        mm      d=AQ0  a=C b=R2Q mod=2

        ; exponents dp + kp(p-1) and dq + kq(q-1)
        sub     d=MP a=N b=ONE len=S
        sub     d=MQ a=Q b=ONE len=S
        mul     d=T[2]  a=T[15] b=MP rows=1 len=S
        mul     d=T[18] a=T[31] b=MQ rows=1 len=S
        add     d=XP a=XP b=T[2]  len=S2
        add     d=XQ a=XQ b=T[18] len=S2

        ; k p and k' q
        mul     d=MP a=T[14] b=N rows=1 len=S
        mul     d=MQ a=T[30] b=Q rows=1 len=S

        mm      d=ACC2 a=ACC1 b=WRP
        mm      d=AQ2  a=AQ1  b=WRQ mod=2

        ; Entry 1 of each table gets c0 R + k p + c1 W R, a random
        ; representative of m R mod p, and likewise for q.
        add     d=ACC0 a=ACC0 b=MP len=S3
        add     d=AQ0  a=AQ0  b=MQ len=S3

        jsle    16 crt_w4
        jsle    32 crt_w5

        ; four-bit window tables
crt_w4:
        mm      d=T[0]  a=R2  b=ONE
        mm      d=T[16] a=R2Q b=ONE mod=2
        add     d=T[1]  a=ACC0 b=ACC2 len=S3
        add     d=T[17] a=AQ0  b=AQ2  len=S3
.rep i 2 15
        mm      d=T[{i}]    a=T[{i-1}]  b=T[1]
        mm      d=T[{i+16}] a=T[{i+15}] b=T[17] mod=2
.endrep
        ; Both halves side by side, one window of each per pass. The first
        ; window only selects the starting entries.
        setwin  4
        ldc     c0 nwin_p
        ldpos   nwin_p
        ext     a=XP width=win imm=pos len=S2
        ldwin
        ext     a=XQ width=win imm=pos len=S2
        ldwin2
        decpos
        copy    d=ACC0 a=T[win]     len=S3
        copy    d=AQ0  a=T[16+win2] len=S3
        djnz    c0 crt_loop
crt_loop:
        ext     a=XP width=win imm=pos len=S2
        mm      d=ACC1 a=ACC0 b=ACC0
        mm      d=AQ1  a=AQ0  b=AQ0 mod=2
        ldwin
        ext     a=XQ width=win imm=pos len=S2
        mm      d=ACC2 a=ACC1 b=ACC1
        mm      d=AQ2  a=AQ1  b=AQ1 mod=2
        ldwin2
        decpos
        mm      d=ACC1 a=ACC2 b=ACC2
        mm      d=AQ1  a=AQ2  b=AQ2 mod=2
        mm      d=ACC2 a=ACC1 b=ACC1
        mm      d=AQ2  a=AQ1  b=AQ1 mod=2
        mm      d=ACC0 a=ACC2 b=T[win]
        mm      d=AQ0  a=AQ2  b=T[16+win2] mod=2
        djnz    c0 crt_loop
        jmp     crt_garner

        ; five-bit window tables
crt_w5:
        mm      d=T[0]  a=R2  b=ONE
        mm      d=TQ[0] a=R2Q b=ONE mod=2
        add     d=T[1]  a=ACC0 b=ACC2 len=S3
        add     d=TQ[1] a=AQ0  b=AQ2  len=S3
.rep i 2 31
        mm      d=T[{i}]  a=T[{i-1}]  b=T[1]
        mm      d=TQ[{i}] a=TQ[{i-1}] b=TQ[1] mod=2
.endrep
        setwin  5
        ldc     c0 nwin_p
        ldpos   nwin_p
        ext     a=XP width=win imm=pos len=S2
        ldwin
        ext     a=XQ width=win imm=pos len=S2
        ldwin2
        decpos
        copy    d=ACC0 a=T[win]   len=S3
        copy    d=AQ0  a=TQ[win2] len=S3
        djnz    c0 crt_loop5
crt_loop5:
        ext     a=XP width=win imm=pos len=S2
        mm      d=ACC1 a=ACC0 b=ACC0
        mm      d=AQ1  a=AQ0  b=AQ0 mod=2
        ldwin
        ext     a=XQ width=win imm=pos len=S2
        mm      d=ACC2 a=ACC1 b=ACC1
        mm      d=AQ2  a=AQ1  b=AQ1 mod=2
        ldwin2
        decpos
        mm      d=ACC1 a=ACC2 b=ACC2
        mm      d=AQ1  a=AQ2  b=AQ2 mod=2
        mm      d=ACC2 a=ACC1 b=ACC1
        mm      d=AQ2  a=AQ1  b=AQ1 mod=2
        mm      d=ACC1 a=ACC2 b=ACC2
        mm      d=AQ1  a=AQ2  b=AQ2 mod=2
        mm      d=ACC0 a=ACC1 b=T[win]
        mm      d=AQ0  a=AQ1  b=TQ[win2] mod=2
        djnz    c0 crt_loop5

        ; Garner: S = sq + q ((sp - sq) qinv mod p). sp qinv comes from the
        ; Montgomery form of sp and qinv, sq qinv from sq and qinv R in RES.
crt_garner:
        mmx     d=RES  a=QINV b=R2
        mmx     d=AQ1  a=AQ0  b=ONE mod=3
        mmx     d=ACC1 a=ACC0 b=QINV
        mmx     d=T[7]  a=WRP b=R2
        mmx     d=T[23] a=WRQ b=R2Q mod=3
        call    crt_keep
        mmx     d=ACC2 a=AQ1 b=RES
        modsub  d=ACC0 a=ACC1 b=ACC2 c=N len=S3
        mul     d=X1 a=ACC0 b=Q rows=S len=S
        sets    full
        setw    d=X0 imm=0 len=S
        sets    half
        copy    d=X0 a=AQ1 len=S
        sets    full
        add     d=X1 a=X1 b=X0 len=S
        sets    half

        ; verify S^e against m mod p and mod q with two-bit windows, S R
        ; mod p and mod q going straight into entry 1 of the tables
        copy    d=C a=X1    len=S2
        copy    d=K a=X1+S2 len=S
        mmx     d=ACC1 a=C b=R2
        mmx     d=AQ1  a=C b=R2Q mod=3
        mmx     d=ACC2 a=K b=T[7]
        mmx     d=AQ2  a=K b=T[23] mod=3

        ; From here the MMX entries hold the fresh n0'. The loop below needs
        ; only the MM entries, so c0 B/R, B/R and n0' p are formed meanwhile.
        mload   a=N b=XP mod=1 len=S
        mload   a=Q b=XQ mod=3 len=S
        mmx     d=RES  a=MP b=B
        mmx     d=DIFF a=MP b=B mod=3
        mmx     d=T[6]  a=B b=ONE
        mmx     d=T[22] a=B b=ONE mod=3
        mul     d=C a=XP b=N rows=2 len=2
        mul     d=K a=XQ b=Q rows=2 len=2

        modadd  d=T[1]  a=ACC1 b=ACC2 c=N len=S3
        modadd  d=T[17] a=AQ1  b=AQ2  c=Q len=S3
        mm      d=T[0]  a=R2  b=ONE
        mm      d=T[16] a=R2Q b=ONE mod=2
        mm      d=T[2]  a=T[1]  b=T[1]
        mm      d=T[18] a=T[17] b=T[17] mod=2
        mm      d=T[3]  a=T[2]  b=T[1]
        mm      d=T[19] a=T[18] b=T[17] mod=2
        setwin  2
        ldc     c0 nwin_e
        ldpos   nwin_e
        sets    full
        ext     a=X0+S2 width=win imm=pos len=XW
        sets    half
        ldwin
        decpos
        copy    d=ACC0 a=T[win]    len=S3
        copy    d=AQ0  a=T[16+win] len=S3
        djnz    c0 crt_verify
crt_verify:
        sets    full
        ext     a=X0+S2 width=win imm=pos len=XW
        sets    half
        mm      d=ACC1 a=ACC0 b=ACC0
        mm      d=AQ1  a=AQ0  b=AQ0 mod=2
        ldwin
        decpos
        mm      d=ACC2 a=ACC1 b=ACC1
        mm      d=AQ2  a=AQ1  b=AQ1 mod=2
        mm      d=ACC0 a=ACC2 b=T[win]
        mm      d=AQ0  a=AQ2  b=T[16+win] mod=2
        djnz    c0 crt_verify

        ; Both sides canonical and scaled by B/R: m B/R = c0 B/R + c1, and
        ; S^e B/R from the accumulators by one MMX with B/R, which also
        ; leaves Montgomery form. The m side goes to T[4] and T[20], which no
        ; array operation of the check reads. n0' p + 1 and n0' q + 1 must
        ; be zero mod 2^128, so a wrong fresh n0' cannot pass unseen.
        modadd  d=T[4]  a=RES  b=MQ c=N len=S
        modadd  d=T[20] a=DIFF b=MQ c=Q len=S
        add     d=T[5]  a=C b=ONE len=2
        add     d=T[21] a=K b=ONE len=2
        mmx     d=ACC2 a=ACC0 b=T[6]
        mmx     d=AQ2  a=AQ0  b=T[22] mod=3

        ; A mismatch depends on the key, so it is taken only here, once,
        ; and ends the job before the result is staged.
        xor     d=ACC2 a=ACC2 b=T[4]  len=S
        xor     d=AQ2  a=AQ2  b=T[20] len=S
        or      d=ACC2 a=ACC2 b=AQ2   len=S
        or      d=ACC2 a=ACC2 b=T[5]  len=2
        or      d=ACC2 a=ACC2 b=T[21] len=2
        iszero  a=ACC2 len=S
        jnf     crt_fault
        sets    full
        store   d=X1 kind=N
        end     OK

crt_fault:
        end     FAULT

; -----------------------------------------------------------------------------
; CRT routines
; -----------------------------------------------------------------------------
; Inputs of the check, taken while the array forms sp and sq. m is split at
; W into c0 (MP) and c1 (MQ) before S overwrites X1. n0' of both primes is
; derived again into XP and XQ. B is 2^64, so that c1 W B/R = c1, or 1 at
; s = 2, where p may lie below 2^64 and c1 is zero.
crt_keep:
        setw    d=MP imm=0 len=S3
        copy    d=MP a=X1    len=S2
        copy    d=MQ a=X1+S2 len=S
        n0      d=XP a=N len=2
        n0      d=XQ a=Q len=2
        setw    d=B imm=1 len=S3
        jsle    2 crt_keep_end
        setw    d=B imm=0 len=1
        sub     d=B a=B b=ONE len=1
        add     d=B a=B b=ONE len=2
crt_keep_end:
        ret

crt_rand:
        rand    d=T[15] len=1
        rand    d=T[31] len=1
        rand    d=T[14] len=1
        rand    d=T[30] len=1
        ret

; Entered at the full length, left at the half length. Parity and range
; of p, q and qinv are key checks, each taken once at this fixed point.
crt_check:
        sets    half
        bit     a=N imm=0 len=1
        jnf     even_error
        bit     a=Q imm=0 len=1
        jnf     even_error
        sets    full

        ; e odd and at least 3
        bit     a=X0+S2 imm=0 len=1
        jnf     range_error
        setw    d=X1+S2 imm=3 len=1
        cmplt   a=X0+S2 b=X1+S2 len=EW
        jf      range_error
        setw    d=X1+S2 imm=0 len=1

        ; m below N
        mul     d=X0 a=N b=Q rows=H len=H
        cmplt   a=X1 b=X0 len=S
        jnf     range_error

        ; qinv below p, and the top word of each prime set
        sets    half
        cmplt   a=QINV b=N len=S
        jnf     range_error
        iszero  a=N+E1 len=1
        jf      range_error
        iszero  a=Q+E1 len=1
        jf      range_error
        ret

; n0', N^ and the four modulus entries: N^ of p, p, N^ of q, q
crt_const:
        setw    d=ONE imm=1 len=1
        n0      d=N0 a=N len=2
        n0      d=Q0 a=Q len=2
        mul     d=NH a=N0 b=N rows=2 len=S
        mul     d=QH a=Q0 b=Q rows=2 len=S
        mload   a=NH b=N0 mod=0 len=S2
        mload   a=N  b=N0 mod=1 len=S
        mload   a=QH b=Q0 mod=2 len=S2
        mload   a=Q  b=Q0 mod=3 len=S
        ret

; n0', N^, the modulus entries and R^2 of both primes, as crt_const and
; crt_r2 but with the doublings of p and q alternating on the lane. The
; products for N^ and the modulus loads go between the first doublings,
; once their n0' is written.
crt_derive:
        setw    d=ONE imm=1 len=1
        setw    d=ACC0+E1 imm=1 len=1
        setw    d=AQ0+E1  imm=1 len=1
        n0      d=N0 a=N len=2
        n0      d=Q0 a=Q len=2
        ldc     c1 dbl
        dblstep d=ACC0 a=ACC0 c=N imm=2
        dblstep d=AQ0  a=AQ0  c=Q imm=3
        mul     d=NH a=N0 b=N rows=2 len=S
        mul     d=QH a=Q0 b=Q rows=2 len=S
.rep i 1 3
        djnz    c1 crt_derive{i}
crt_derive{i}:
        dblstep d=ACC0 a=ACC0 c=N imm=0
        dblstep d=AQ0  a=AQ0  c=Q imm=1
.endrep
        mload   a=NH b=N0 mod=0 len=S2
        mload   a=N  b=N0 mod=1 len=S
        mload   a=QH b=Q0 mod=2 len=S2
        mload   a=Q  b=Q0 mod=3 len=S
        jmp     crt_dbl_next

; R^2 of both primes. SEFF is the word count of L/2 bytes, and the check
; has made sure that each prime fills it, so 2^(64(SEFF-1)) is below both.
; Both doubling chains run DBL steps and end with one correction each.
crt_r2:
        setw    d=ACC0+E1 imm=1 len=1
        setw    d=AQ0+E1  imm=1 len=1
        ldc     c1 dbl
        dblstep d=ACC0 a=ACC0 c=N imm=2
        dblstep d=AQ0  a=AQ0  c=Q imm=3
        jmp     crt_dbl_next
crt_dbl:
        dblstep d=ACC0 a=ACC0 c=N imm=0
        dblstep d=AQ0  a=AQ0  c=Q imm=1
crt_dbl_next:
        djnz    c1 crt_dbl
        dblend  d=ACC0 a=ACC0 c=N imm=0
        dblend  d=AQ0  a=AQ0  c=Q imm=1
        ldc     c1 sqr
crt_sqr:
        mmx     d=ACC1 a=ACC0 b=ACC0 rows=SEFF
        mmx     d=AQ1  a=AQ0  b=AQ0  rows=SEFF mod=3
        mmx     d=ACC0 a=ACC1 b=ACC1 rows=SEFF
        mmx     d=AQ0  a=AQ1  b=AQ1  rows=SEFF mod=3
        djnz    c1 crt_sqr
        copy    d=R2  a=ACC0 len=S3
        copy    d=R2Q a=AQ0  len=S3
        ret

; -----------------------------------------------------------------------------
; RSA slot preparation
; -----------------------------------------------------------------------------
; Writes R^2 mod p to prepared word 0 and R^2 mod q to prepared word 32.
; A key that fails the prime checks gets no constants.
slot_prep:
        jslot   1 slot_prep_ecc
        sets    half
        key     d=N offset=0  len=S
        key     d=Q offset=32 len=S
        exec
        bit     a=N imm=0 len=1
        jnf     even_error
        bit     a=Q imm=0 len=1
        jnf     even_error
        iszero  a=N+E1 len=1
        jf      range_error
        iszero  a=Q+E1 len=1
        jf      range_error
        call    crt_const
        call    crt_r2
        kput    d=R2  offset=0  len=S
        kput    d=R2Q offset=32 len=S
        end     OK
.endscope

; -----------------------------------------------------------------------------
; MODINV
; -----------------------------------------------------------------------------
; a^(p-2) by the fixed-window loop of the blinded exponent, over every
; window of a (s+1)-word exponent, so a = 0 gives 0.
modinv:
        load    d=B kind=N
        load    d=N kind=N
        exec
        call    check_n
        cmplt   a=B b=N len=S
        jnf     range_error
        call    prep
        setw    d=C imm=2 len=1
        sub     d=X1 a=N b=C len=S
        setwin  4
        jsle    32 modinv_w5
        jmp     modinv_count
modinv_w5:
        setwin  5
modinv_count:
        ldc     c0 nwin_p
        ldpos   nwin_p
        jsle    32 modinv_expo5
        call    expo4_x
        jmp     modinv_store
modinv_expo5:
        call    expo5_x
modinv_store:
        store   d=RES kind=N
        end     OK
