; =============================================================================
; ipk_ed25519.uc : Ed25519 base-point product
; =============================================================================

.scope ed25519 smax=4

; -----------------------------------------------------------------------------
; Registers
; -----------------------------------------------------------------------------
; XP and ZP hold the ladder pair as in the X25519 program. X2 : Z2 is [k]B and
; X3 : Z3 is [k+1]B after the ladder. EX : EY : EZ is the Edwards point before
; its x is scaled by 2cv, and NEGX : NEGY : NEGZ stands for -B in that form.
; TQ and QA to QC serve the power chain of lane 1 as T and ACC0 to ACC2 serve
; that of lane 0.
.table   XP 2
.table   ZP 2
.table   TQ 16
.reg     XU A24 MP A2 ORDER GRAY TOP EP EQ QA QB QC
.reg     SA SB SC SD AA BB DA CB EE SS TT
.reg     F45 R45 AP NEGX NEGY NEGZ
.reg     X2 Z2 X3 Z3
.reg     V1 V2 V3 V4 W SQ PR WZ P2 P3 ZZ XS SUM DIF Y
.reg     EX EY EZ WX

; -----------------------------------------------------------------------------
; Base-point product
; -----------------------------------------------------------------------------
; [x]B with x in B, below 2^255 and zero above word s-1, t in C and the
; projective Z in K (one entropy word each), and N = p with prep run. Leaves
; x and y canonical in ACC0 and ACC1 and the encoding in RES. T[0..15] and
; ACC2 are overwritten as well.
ed25519_base:
        xconst  d=MP imm=P25519_SHIFTED len=S3
        xconst  d=ORDER imm=ORDER_CURVE len=S3
        xconst  d=AA imm=A24 len=S3
        xconst  d=BB imm=A25519 len=S3
        setw    d=SS imm=9 len=S3
        setw    d=SD imm=1 len=S3
        setw    d=F45 imm=45 len=S3
        or      d=SD a=SD b=K len=1

        ; l from 8l, exact because no modulus is added to an even value
        halve   d=ORDER a=ORDER c=N len=S
        halve   d=ORDER a=ORDER c=N len=S
        halve   d=ORDER a=ORDER c=N len=S

        ; Montgomery forms of u = 9, a24, A and Z
        mm      d=XU a=SS b=R2 more=1
        mm      d=A24 a=R2 b=AA more=1
        mm      d=CB a=BB b=R2 more=1
        mm      d=DA a=R2 b=SD

        ; k = x + t l is below 2^255 + 2^317, so 318 ladder steps take it.
        ; 2k xor 4k shifts out the swap of every step and then k_0 for a
        ; final swap, because k may be odd.
        mul     d=TT a=C b=ORDER rows=1 len=S
        add     d=GRAY a=B b=TT len=S1
        add     d=SA a=GRAY b=GRAY len=S1
        add     d=SB a=SA b=SA len=S1
        xor     d=GRAY a=SA b=SB len=S1

        ; v^2 = u^3 + A u^2 + u, and R, 45 R
        add     d=TT a=XU b=CB len=S3
        mm      d=EE a=R2 b=ONE more=1
        mm      d=BB a=XU b=TT more=1
        mm      d=R45 a=F45 b=R2
        add     d=TT a=BB b=EE len=S3
        mm      d=T[0] a=XU b=TT

        ; c v, with c the root of -(A + 2) that the birational map uses and v
        ; that of B, is a'^((p+3)/8) for a' = -(A + 2) v^2. The lane has no
        ; constant for it, so it is raised beside the inversion.
        add     d=SS a=EE b=EE len=S3
        add     d=SS a=SS b=CB len=S3
        mm      d=AP a=SS b=T[0] more=1
        mm      d=NEGX a=R45 b=SS
        sub     d=AP a=MP b=AP len=S3
        add     d=A2 a=CB b=CB len=S3

        ; -B as (45 (A + 2) : 8 a' : 10 a') before x is scaled by 2cv
        add     d=NEGZ a=AP b=AP len=S3
        add     d=NEGY a=NEGZ b=NEGZ len=S3
        add     d=NEGY a=NEGY b=NEGY len=S3
        add     d=NEGZ a=NEGY b=NEGZ len=S3
        xconst  d=TOP imm=U_MASK len=S
        add     d=TOP a=TOP b=ONE len=S

        ; exponents p - 2 and (p + 3)/8
        setw    d=SA imm=2 len=S3
        setw    d=SB imm=3 len=S3
        sub     d=EP a=N b=SA len=S
        add     d=EQ a=N b=SB len=S
        halve   d=EQ a=EQ c=N len=S
        halve   d=EQ a=EQ c=N len=S
        halve   d=EQ a=EQ c=N len=S

        ; start pair (Z : 0) and (u Z : Z)
        copy    d=XP[0] a=DA len=S3
        setw    d=ZP[0] imm=0 len=S3
        copy    d=ZP[1] a=DA len=S3
        mm      d=XP[1] a=XU b=DA
        add     d=GRAY a=GRAY b=GRAY len=S1
        ldswap
        ldc     c0 imm 318

; -----------------------------------------------------------------------------
; Ladder step
; -----------------------------------------------------------------------------
ed25519_step:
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
        add     d=GRAY a=GRAY b=GRAY len=S1
        mm      d=ZP[0] a=EE b=SA more=1
        mm      d=XP[1] a=SS b=SS
        ldswap
        djnz    c0 ed25519_step

        ; The last carry is k_0, which names the entry that holds [k]B.
        copy    d=X2 a=XP[swap] len=S3
        copy    d=Z2 a=ZP[swap] len=S3
        copy    d=X3 a=XP[~swap] len=S3
        copy    d=Z3 a=ZP[~swap] len=S3

; -----------------------------------------------------------------------------
; y-recovery and birational map
; -----------------------------------------------------------------------------
        ; Okeya-Sakurai y-recovery, Y over 2 v Z2^2 Z3
        mm      d=V1 a=XU b=Z2 more=1
        mm      d=W a=Z2 b=A2 more=1
        mm      d=V4 a=XU b=X2 more=1
        mm      d=ZZ a=Z2 b=Z3
        add     d=SUM a=X2 b=Z2 len=S3
        subadd  d=DIF a=X2 b=Z2 c=MP len=S3
        subadd  d=SB a=X2 b=V1 c=MP len=S3
        add     d=V2 a=X2 b=V1 len=S3
        add     d=V2 a=V2 b=W len=S3
        add     d=V4 a=V4 b=Z2 len=S3
        mm      d=SQ a=SB b=SB more=1
        mm      d=PR a=V2 b=V4 more=1
        mm      d=WZ a=W b=Z2 more=1
        mm      d=XS a=X2 b=SUM

        ; canonical Z2 and Z3 for the zero tests
        mmx     d=AA a=Z2 b=ONE
        mmx     d=BB a=Z3 b=ONE

        subadd  d=P2 a=PR b=WZ c=MP len=S3
        mm      d=V3 a=SQ b=X3 more=1
        mm      d=P3 a=P2 b=Z3 more=1
        mm      d=EX a=ZZ b=XS
        subadd  d=Y a=P3 b=V3 c=MP len=S3

        ; x = 2cv X2 Z2 Z3 / Y and y = (X2 - Z2) / (X2 + Z2), over one
        ; denominator
        mm      d=EZ a=Y b=SUM more=1
        mm      d=EY a=DIF b=Y

        ; [k+1]B at infinity leaves [k]B = -B, and [k]B at infinity the
        ; identity. Both make Y zero, so the selects replace the point.
        iszero  a=BB len=S
        sel     d=EX a=NEGX b=EX len=S3
        sel     d=EY a=NEGY b=EY len=S3
        sel     d=EZ a=NEGZ b=EZ len=S3
        iszero  a=AA len=S
        sel     d=EY a=AP b=EY len=S3
        sel     d=EZ a=AP b=EZ len=S3
        add     d=WX a=EX b=EX len=S3

; -----------------------------------------------------------------------------
; Inversion and c v
; -----------------------------------------------------------------------------
; EZ^(p-2) on lane 0 and a'^((p+3)/8) on lane 1, with four-bit windows of
; both exponents at one bit position, so the two chains take one's time.
        mm      d=T[0] a=R2 b=ONE more=1
        mm      d=TQ[0] a=ONE b=R2
        copy    d=T[1] a=EZ len=S3
        copy    d=TQ[1] a=AP len=S3
.rep i 2 15
        mm      d=T[{i}] a=T[{i-1}] b=T[1] more=1
        mm      d=TQ[{i}] a=TQ[{i-1}] b=TQ[1]
.endrep
        mm      d=ACC0 a=R2 b=ONE more=1
        mm      d=QA a=ONE b=R2
        setwin  4
        ldc     c1 fermat
        ldpos   fermat
ed25519_fermat:
        ext     a=EP width=win imm=pos len=S
        mm      d=ACC1 a=ACC0 b=ACC0 chain=1 more=1
        mm      d=QB a=QA b=QA chain=1
        ldwin
        ext     a=EQ width=win imm=pos len=S
        mm      d=ACC2 a=ACC1 b=ACC1 chain=1 more=1
        mm      d=QC a=QB b=QB chain=1
        ldwin2
        decpos
        mm      d=ACC1 a=ACC2 b=ACC2 chain=1 more=1
        mm      d=QB a=QC b=QC chain=1
        mm      d=ACC2 a=ACC1 b=ACC1 chain=1 more=1
        mm      d=QC a=QB b=QB chain=1
        mm      d=ACC0 a=T[win] b=ACC2 chain=1 more=1
        mm      d=QA a=TQ[win2] b=QC chain=1
        djnz    c1 ed25519_fermat

; -----------------------------------------------------------------------------
; Affine point and encoding
; -----------------------------------------------------------------------------
        mm      d=SC a=WX b=ACC0 more=1
        mm      d=SD a=ACC0 b=EY
        mm      d=WX a=SC b=QA
        mmx     d=ACC1 a=SD b=ONE
        mmx     d=ACC0 a=WX b=ONE
        or      d=TT a=ACC1 b=TOP len=S
        bit     a=ACC0 imm=0 len=1
        sel     d=RES a=TT b=ACC1 len=S
        ret

.endscope
