; =============================================================================
; ed25519_base_program.uc : bench job around the Ed25519 base-point product
; =============================================================================

; Job 0x28 loads x, draws t and the projective Z, and stores the encoding of
; [x]B followed by its x and y.
bench_entry:
        jopc    0x28 ed25519_bench
        jmp     entry

ed25519_bench:
        load    d=B kind=N
        rand    d=C len=1
        rand    d=K len=1
        exec
        xconst  d=N imm=P25519 len=S3
        call    prep
        call    ed25519_base
        store   d=RES kind=N
        store   d=ACC0 kind=N
        store   d=ACC1 kind=N
        end     OK
