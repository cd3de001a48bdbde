; =============================================================================
; seq_lanes_partners.uc : lane partners reading one register, refused
; =============================================================================

; Both lanes read the B words of R in the same slots.

.reg     N D0 D1 A0 A1 R

entry:
        exec
        mm      d=D0 a=A0 b=R more=1
        mm      d=D1 a=A1 b=R                       ; refused
        end     OK
