; =============================================================================
; bank_extra_program.uc : program added behind the shipped ones
; =============================================================================

; A program of its own scope that shares registers and instructions with the
; others. Assembled after the shipped sources, it must leave their start
; banks, schedules and cycle counts unchanged.

.scope extra smax=9
.reg     P0 P1 P2 P3 P4
.table   TE 4

extra_program:
        load    d=B kind=N
        load    d=N kind=N
        exec
        call    check_n
        call    prep
        mm      d=P0 a=B b=R2
        add     d=P1 a=P0 b=ONE len=S
        mm      d=P2 a=P1 b=P0 more=1
        mm      d=P3 a=P0 b=ACC0
        modadd  d=TE[0] a=P2 b=P3 c=N len=S
        sub     d=TE[1] a=TE[0] b=C len=S
        mm      d=P4 a=TE[1] b=P2
        mmx     d=RES a=P4 b=ONE
        store   d=RES kind=N
        end     OK
.endscope
