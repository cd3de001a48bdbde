; =============================================================================
; seq_load_call.uc : loading register written in a called routine, refused
; =============================================================================

.reg     N B C

entry:
        load    d=N kind=N
        jopc    0x01 modexp
        exec
        end     UNSUPPORTED

modexp:
        copy    d=C a=B len=S
        call    helper
        exec
        end     OK

helper:
        add     d=N a=B b=C len=S   ; refused
        ret
