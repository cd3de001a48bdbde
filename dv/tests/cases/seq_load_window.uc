; =============================================================================
; seq_load_window.uc : window operand over a loading entry, refused
; =============================================================================

.reg     N B C
.table   T 16

entry:
        load    d=T[3] kind=N
        load    d=B kind=N
        mm      d=C a=T[win] b=B    ; refused
        exec
        end     OK
