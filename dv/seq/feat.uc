; =============================================================================
; feat.uc : bench programs for trains and register pairs
; =============================================================================

; -----------------------------------------------------------------------------
; Dispatch
; -----------------------------------------------------------------------------
; The count is taken in the first cycles of every job, so it must be complete
; when the set-up cycles end.
test_entry:
        setwin  5
        ldc     c2 nwin_x
        jopc    0x20 trains
        jopc    0x21 pairs
        jopc    0x22 counts
        jopc    0x23 muls
        jopc    0x24 chains
        jopc    0x25 chain_loop
        jopc    0x26 chain_b
        jopc    0x27 release
        jmp     entry

; -----------------------------------------------------------------------------
; Two- and four-operation trains
; -----------------------------------------------------------------------------
trains:
        load    d=B kind=N
        load    d=C kind=N
        load    d=N kind=N
        exec
        call    check_n
        call    check_bc
        call    prep
        ; two-operation producer, one-operation consumers
        mm      d=ACC0 a=B b=C more=1
        mm      d=ACC1 a=B b=B
        mmx     d=RES a=ACC0 b=R2
        mmx     d=ACC2 a=ACC1 b=R2
        store   d=RES kind=N
        store   d=ACC2 kind=N

        ; four-operation producer, consumers of one and two operations
        mm      d=T[0] a=B b=C more=1
        mm      d=T[1] a=B b=B more=1
        mm      d=T[2] a=C b=C more=1
        mm      d=T[3] a=C b=B
        mmx     d=T[4] a=T[3] b=R2
        mmx     d=T[5] a=T[0] b=R2 more=1
        mmx     d=T[6] a=T[1] b=R2
        mmx     d=T[7] a=T[2] b=R2
        store   d=T[4] kind=N
        store   d=T[5] kind=N
        store   d=T[6] kind=N
        store   d=T[7] kind=N

        ; two-operation producer feeding a two-operation consumer
        mm      d=ACC0 a=B b=C more=1
        mm      d=ACC1 a=C b=C
        mm      d=ACC2 a=ACC0 b=ACC1 more=1
        mm      d=RES a=ACC1 b=ACC1
        mmx     d=ACC0 a=ACC2 b=R2 more=1
        mmx     d=ACC1 a=RES b=R2
        mmx     d=ACC2 a=ACC0 b=R2
        mmx     d=RES a=ACC1 b=R2
        store   d=ACC2 kind=N
        store   d=RES kind=N
        end     OK

; -----------------------------------------------------------------------------
; Register pair selected by a secret bit
; -----------------------------------------------------------------------------
; T[1] is rewritten just before the secret-selected read, so the read must
; wait for it whichever register the bit selects.
pairs:
        load    d=T[0] kind=N
        load    d=C kind=N
        load    d=N kind=N
        rand    d=K len=1
        exec
        call    check_n
        call    prep
        mmx     d=ACC2 a=C b=R2
        mmx     d=T[1] a=ACC2 b=ONE
        bit     a=K imm=0 len=1
        ldswap
        mmx     d=ACC0 a=T[swap] b=R2
        mmx     d=RES a=ACC0 b=ONE
        store   d=RES kind=N
        end     OK

; -----------------------------------------------------------------------------
; Blinded window count from the first cycles of the job
; -----------------------------------------------------------------------------
counts:
        exec
        setw    d=ACC0 imm=0 len=S
        setw    d=ONE imm=1 len=S
counts_loop:
        add     d=ACC0 a=ACC0 b=ONE len=S
        djnz    c2 counts_loop
        store   d=ACC0 kind=N
        end     OK

; -----------------------------------------------------------------------------
; Array consumer of a long MUL
; -----------------------------------------------------------------------------
; The MM streams the s+3 low words of the product as its digits and is issued
; as soon as the scoreboard lets it start on the MUL's first words. C is kept
; below 2^143, so the product lies below the redundant bound.
muls:
        load    d=B kind=N
        load    d=C kind=N
        load    d=N kind=N
        exec
        call    check_n
        call    check_bc
        call    prep
        mul     d=X0 a=B b=C rows=S len=S
        mm      d=ACC1 a=X0 b=R2
        mmx     d=RES a=ACC1 b=ONE
        store   d=RES kind=N
        end     OK

; -----------------------------------------------------------------------------
; Chained trains and modulus entries per operation
; -----------------------------------------------------------------------------
; C is a second modulus of the same length, loaded into entries 2 and 3. A
; two-operation train squares B modulo N and modulo C, and two chained trains
; square both results again. A one-operation chained run then feeds an MMX
; from the operand memory and an ALU copy of its last result.
chains:
        load    d=B kind=N
        load    d=C kind=N
        load    d=N kind=N
        exec
        call    check_n
        call    prep
        n0      d=T[8] a=C len=2
        mul     d=T[9] a=T[8] b=C rows=2 len=S
        mload   a=T[9] b=T[8] mod=2 len=S2
        mload   a=C b=T[8] mod=3 len=S

        ; two moduli in one train
        mm      d=ACC0 a=B b=B more=1
        mm      d=ACC1 a=B b=B mod=2
        mm      d=ACC2 a=ACC0 b=ACC0 more=1 chain=1
        mm      d=RES  a=ACC1 b=ACC1 mod=2 chain=1
        mm      d=ACC0 a=ACC2 b=ACC2 more=1 chain=1
        mm      d=ACC1 a=RES  b=RES mod=2 chain=1
        mmx     d=ACC2 a=ACC0 b=ONE more=1
        mmx     d=RES  a=ACC1 b=ONE mod=3
        store   d=ACC2 kind=N
        store   d=RES kind=N

        ; a chain on a product that read the previous chained results
        mm      d=ACC0 a=B b=B more=1
        mm      d=ACC1 a=B b=B mod=2
        mm      d=ACC2 a=ACC0 b=ACC0 more=1 chain=1
        mm      d=RES  a=ACC1 b=ACC1 mod=2 chain=1
        mm      d=ACC0 a=ACC2 b=B more=1
        mm      d=ACC1 a=RES  b=B mod=2
        mm      d=ACC2 a=ACC0 b=ACC0 more=1 chain=1
        mm      d=RES  a=ACC1 b=ACC1 mod=2 chain=1
        mmx     d=ACC0 a=ACC2 b=ONE more=1
        mmx     d=ACC1 a=RES  b=ONE mod=3
        store   d=ACC0 kind=N
        store   d=ACC1 kind=N

        ; one-operation chain read back from the operand memory
        mm      d=ACC0 a=B b=B
        mm      d=ACC1 a=ACC0 b=ACC0 chain=1
        mm      d=ACC2 a=ACC1 b=ACC1 chain=1
        copy    d=T[10] a=ACC2 len=S3
        mmx     d=RES a=ACC2 b=R2
        mmx     d=ACC0 a=T[10] b=ONE
        store   d=RES kind=N
        store   d=ACC0 kind=N
        end     OK

; -----------------------------------------------------------------------------
; Chained squaring runs in a window loop
; -----------------------------------------------------------------------------
; The loop of RSA_CRT in small: ALU operations and waits for the lane between
; the trains, four chained squarings of a pair with moduli N and C, and a
; product by B that starts the next run.
chain_loop:
        load    d=B kind=N
        load    d=C kind=N
        load    d=N kind=N
        exec
        call    check_n
        call    prep
        n0      d=T[8] a=C len=2
        mul     d=T[9] a=T[8] b=C rows=2 len=S
        mload   a=T[9] b=T[8] mod=2 len=S2
        mload   a=C b=T[8] mod=3 len=S
        mm      d=ACC0 a=B b=B more=1
        mm      d=T[0] a=B b=B mod=2
        ldc     c0 imm 5
chain_loop_pass:
        bit     a=B imm=0 len=1
        mm      d=ACC1 a=ACC0 b=ACC0 more=1 chain=1
        mm      d=T[1] a=T[0] b=T[0] mod=2 chain=1
        ldswap
        bit     a=B imm=1 len=1
        mm      d=ACC2 a=ACC1 b=ACC1 more=1 chain=1
        mm      d=T[2] a=T[1] b=T[1] mod=2 chain=1
        ldswap
        mm      d=ACC1 a=ACC2 b=ACC2 more=1 chain=1
        mm      d=T[1] a=T[2] b=T[2] mod=2 chain=1
        mm      d=ACC2 a=ACC1 b=ACC1 more=1 chain=1
        mm      d=T[2] a=T[1] b=T[1] mod=2 chain=1
        mm      d=ACC0 a=ACC2 b=B more=1
        mm      d=T[0] a=T[2] b=B mod=2
        djnz    c0 chain_loop_pass
        mmx     d=ACC1 a=ACC0 b=ONE more=1
        mmx     d=T[1] a=T[0] b=ONE mod=3
        store   d=ACC1 kind=N
        store   d=T[1] kind=N
        end     OK

; -----------------------------------------------------------------------------
; Chained products with B from the array
; -----------------------------------------------------------------------------
; The loop above with the product by b chained as well, written with B = the
; result just produced. Its A is a copy of b made by the lane just before, so
; the train must wait for A although it takes B from the array.
chain_b:
        load    d=B kind=N
        load    d=C kind=N
        load    d=N kind=N
        exec
        call    check_n
        call    prep
        n0      d=T[8] a=C len=2
        mul     d=T[9] a=T[8] b=C rows=2 len=S
        mload   a=T[9] b=T[8] mod=2 len=S2
        mload   a=C b=T[8] mod=3 len=S
        mm      d=ACC0 a=B b=B more=1
        mm      d=T[0] a=B b=B mod=2
        ldc     c0 imm 5
chain_b_pass:
        mm      d=ACC1 a=ACC0 b=ACC0 more=1 chain=1
        mm      d=T[1] a=T[0] b=T[0] mod=2 chain=1
        mm      d=ACC2 a=ACC1 b=ACC1 more=1 chain=1
        mm      d=T[2] a=T[1] b=T[1] mod=2 chain=1
        mm      d=ACC1 a=ACC2 b=ACC2 more=1 chain=1
        mm      d=T[1] a=T[2] b=T[2] mod=2 chain=1
        copy    d=T[11] a=B len=S3
        mm      d=ACC2 a=ACC1 b=ACC1 more=1 chain=1
        mm      d=T[2] a=T[1] b=T[1] mod=2 chain=1
        mm      d=ACC0 a=T[11] b=ACC2 more=1 chain=1
        mm      d=T[0] a=T[11] b=T[2] mod=2 chain=1
        djnz    c0 chain_b_pass
        mmx     d=ACC1 a=ACC0 b=ONE more=1
        mmx     d=T[1] a=T[0] b=ONE mod=3
        store   d=ACC1 kind=N
        store   d=T[1] kind=N
        end     OK

; -----------------------------------------------------------------------------
; Release of registers read by the array
; -----------------------------------------------------------------------------
; Each SETW with the immediate 1445 writes a register that the train just
; before it reads, and the bench requires it to issue in the cycle after the
; report of the last train that reads the register. The last two trains show
; an array destination that an unreported train still reads.
release:
        load    d=B kind=N
        load    d=C kind=N
        load    d=N kind=N
        exec
        call    check_n
        call    check_bc
        call    prep
        ; read at the start of a one-operation train
        mm      d=ACC0 a=B b=C
        setw    d=C imm=1445 len=S3

        ; read by the last operation of a four-operation train
        mm      d=T[0] a=B b=B more=1
        mm      d=T[1] a=ACC0 b=B more=1
        mm      d=T[2] a=B b=ACC0 more=1
        mm      d=T[3] a=C b=B
        setw    d=C imm=1445 len=S3

        ; read by two trains, released by the second
        mm      d=ACC1 a=B b=B
        mm      d=ACC2 a=T[0] b=B
        setw    d=B imm=1445 len=S3

        ; array destination of a register the train before reads
        mm      d=ACC1 a=T[1] b=T[2]
        mm      d=T[1] a=T[3] b=T[0]

        mmx     d=RES a=ACC0 b=R2 more=1
        mmx     d=T[4] a=T[3] b=R2 more=1
        mmx     d=T[5] a=ACC2 b=R2 more=1
        mmx     d=T[6] a=ACC1 b=R2
        mmx     d=T[7] a=T[1] b=R2
        store   d=RES kind=N
        store   d=T[4] kind=N
        store   d=T[5] kind=N
        store   d=T[6] kind=N
        store   d=T[7] kind=N
        end     OK
