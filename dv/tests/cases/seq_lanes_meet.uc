; =============================================================================
; seq_lanes_meet.uc : two-lane train whose lanes meet, refused
; =============================================================================

; Lane 0 writes word 0 of T[0] in the slot in which lane 1 reads B word 0 of
; operation 3 from T[1], which starts in the same bank.

.reg     N D1 D2 D3 A0 A1 A2 A3 B0 B1 B2
.table   T 2

entry:
        exec
        mm      d=T[0] a=A0 b=B0 rows=2 len=4 more=1
        mm      d=D1 a=A1 b=B1 rows=2 len=4 more=1
        mm      d=D2 a=A2 b=B2 rows=2 len=4 more=1
        mm      d=D3 a=A3 b=T[1] rows=2 len=4       ; refused
        end     OK
