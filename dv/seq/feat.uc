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
        jopc    0x1f slot_prep_ecc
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
