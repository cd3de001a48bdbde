; =============================================================================
; seq_load_read.uc : lane read of a loading register, refused
; =============================================================================

.reg     N B C

entry:
        load    d=N kind=N
        load    d=B kind=N
        copy    d=C a=N len=S       ; refused
        exec
        end     OK
