=======================
Sequencer and Microcode
=======================

.. sectnum::

Design
======

Each thread has one sequencer (``ipk_seq``, parameter ``THREAD_ID``). It runs
the thread's microcode program from the shared ROM (``ipk_ucode_rom``, one read
port per thread) and issues one instruction per cycle, in program order, to the
Montgomery array, to the thread's ALU lane, to the thread's services or to its
own control logic. A scoreboard holds an instruction until the words it reads
have been written and its destination is free. No control decision depends on
a secret. A secret only selects a window-table entry or one register of a pair,
and the scoreboard then waits on every register the selection could reach.

The sequencer is built from four modules. ``ipk_seq`` holds the fetch, the
issue stage and the control registers. ``ipk_seq_decode`` decodes an
instruction into addresses, word counts and scoreboard masks,
``ipk_seq_sb`` holds the scoreboard and ``ipk_seq_count`` computes the public
counts of a job at its start.

The ROM is a constant table produced by the microcode assembler
(``ucode/ipk_asm.py``) from ``ucode/ipk_main.uc``. The assembler also allocates
the registers and their start banks and computes each program's static cycle
schedule.

Ports
=====

The sequencer's ports are listed below. All are synchronous to ``i_clk``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 18 52

   * - Port
     - Dir
     - Type
     - Use
   * - ``o_rom_addr``
     - out
     - 11
     - ROM address, instruction returned in the next cycle
   * - ``i_rom_data``
     - in
     - ``uc_instr_t``
     - instruction
   * - ``i_start``
     - in
     - 1
     - pulse, starts a job with ``i_params`` (only while idle)
   * - ``i_params``
     - in
     - ``job_params_t``
     - opcode, ``n_bytes``, ``e_bytes`` and ``words`` (s) are used
   * - ``i_abort``
     - in
     - 1
     - pulse, stop issuing and wait for the units
   * - ``o_idle_ack``
     - out
     - 1
     - pulse, the abort is complete and both units are idle
   * - ``o_sys_valid``, ``i_sys_ready``, ``o_sys``
     - out, in, out
     - ``sys_req_t``
     - thread service request
   * - ``i_sys_done``
     - in
     - 1
     - LOAD, KEY, RAND or STORE complete
   * - ``o_mont_valid``, ``i_mont_ready``, ``o_mont``
     - out, in, out
     - ``mont_issue_t``
     - array train
   * - ``i_mont_idle``
     - in
     - 1
     - no train of this thread in flight
   * - ``i_arr_wr_valid``, ``i_arr_wr_addr``
     - in
     - 1, 12
     - array result write, counted by the scoreboard
   * - ``o_alu_valid``, ``i_alu_ready``, ``o_alu``
     - out, in, out
     - ``alu_issue_t``
     - ALU operation
   * - ``i_alu_idle``, ``i_alu_flag``, ``i_alu_xval``
     - in
     - 1, 1, 13
     - lane idle, flag and extract value (valid while idle)
   * - ``i_alu_wr_valid``, ``i_alu_wr_addr``
     - in
     - [2], [2][12]
     - ALU result writes, counted by the scoreboard

A valid output never depends on the matching ready, and it stays asserted with
a stable payload until accepted. After ``i_abort`` the service request is
withdrawn, and an ALU or array issue already offered is held until accepted.

Pipeline
========

The ROM address is registered inside the ROM, so an instruction arrives one
cycle after its fetch. It is decoded into the issue register in the cycle it
arrives (or from a one-entry fetch buffer when the issue register is full). The
decode resolves register addresses, word counts and the scoreboard masks. The
issue stage checks the scoreboard and the unit's ready and issues.

A taken jump, call or return costs one bubble. An instruction after
SYS_LOAD, SYS_KEY, SYS_RAND or SYS_STORE waits for ``i_sys_done``. A job starts
with four set-up cycles in which the public counts below are computed, and then
fetches address 0.

Instruction format
==================

An instruction (``uc_instr_t`` in ``ipk_ucode_pkg``) has 107 bits in the fields
below, most significant first.

========  =====  ============================================================
Field     Bits   Use
========  =====  ============================================================
cls       2      CTRL, ALU, MONT or SYS
op        5      operation of the class (``uc_ctrl_e``, ``alu_op_e``,
                 ``mont_op_e``, ``sys_op_e``)
len       4      word count (``uc_len_e``)
rows      4      array rows (``uc_len_e``)
a b c d   4x15   operands
imm       13     immediate, jump condition value or status
aux       8      class-specific bits (counter and source, width and position
                 selects, modulus entry and train continuation, length kind)
target    11     jump target
========  =====  ============================================================

Word counts select s, s+1, s+2, s+3, EW = ceil(E/8), XW = max(EW, s+1) + 1,
e, 1, 2 or the immediate.

An operand holds a used bit, a mode, a register id (6 bits), a start bank and
an offset of 0, s-1, s+2 or e-1 words, where e is the modulus' own word count
(below). The modes are listed below.

========  ==========================================================  ===========
Mode      Address                                                     Waits on
========  ==========================================================  ===========
DIRECT    id x stride + bank                                          id
WINDOW    (id + window) x stride + bank                               id to id + 2^w - 1
PAIR      (id xor swap) x stride + bank, id even                      id and id + 1
REGION    region base + bank (ids 62 and 63)                          the region
========  ==========================================================  ===========

The control operations are listed below. JF, JNF, LDWIN, LDSWAP, XSWAP, LDSEFF
and LDCX wait until the ALU lane is quiet, and WAIT until both units are.

=========  ====================================================================
Op         Action
=========  ====================================================================
JMP        jump
CALL, RET  call and return, four levels
JOPC       jump if the job opcode equals ``imm``
JSLE       jump if s <= ``imm``
JELE       jump if E <= ``imm`` (exponent bytes)
JF, JNF    jump if the ALU flag is set or clear (public checks only)
LDC        load counter c0 to c3 from a count source
DJNZ       decrement a counter, jump if it is not zero
SETWIN     set the window width w (1 to 5)
LDPOS      set the bit position to w x (windows - 1)
DECPOS     subtract w from the bit position
LDWIN      take the window value from the ALU extract value
LDSWAP     take the swap bit from the ALU flag
LDSEFF     set e = ceil(b/64) from the ALU extract value b (BITLEN)
WAIT       wait for both units
XSWAP      set the swap bit to the ALU flag xor the flag taken by the last
           LDSWAP or XSWAP, and keep the flag for the next one
LDCX       load a counter with a count source less the ALU extract value,
           at least 1
JFLAG      jump if the descriptor flags and ``imm`` share a set bit
=========  ====================================================================

The count sources of LDC and LDPOS are listed below. They depend on public
sizes only.

=========  ====================================================================
Source     Value
=========  ====================================================================
IMM        ``imm``
NWIN_E     ceil(8E / w), windows of the public exponent
NWIN_X     ceil((max(8E, 64(s+1)) + 1) / w), windows of the blinded exponent
DBL        64 + o x 2^(v mod 2), doublings of the R^2 derivation
SQR        3 + floor(v / 2), pairs of squarings of the R^2 derivation
LADDER     64(s + 1), ladder bits
LPAIRS     32(s + 1), pairs of ladder steps
FERMAT     16s, four-bit windows of an s-word exponent
EBITS      8E + 1, bits of the digest plus one
=========  ====================================================================

Here 2s + 6 - e = o x 2^v with o odd, and e is s until LDSEFF sets it. The window counts use a reciprocal multiply
that is exact for every count below 2^13.

An ALU instruction may take its EXT width from w and its immediate from the
bit position. An array instruction with the train bit set is collected, and the
train is issued with the next array instruction, up to four operations. The
instructions of a train must follow each other.

Registers and banks
===================

Registers are windows of s+3 words at a stride that is the smallest power of
two not below s+18, so every start bank fits inside the stride. Register id r
starts at r x stride + bank. Two regions of 144 words at the top of the
partition hold operands longer than a register (exponents, the double-length
MODRED input and k(p-1)). The strides and the ids available are listed below.

==========  ======  =================  ======================================
s           Stride  Ids below regions  Rule
==========  ======  =================  ======================================
2 to 14     32      62                 any program
15 to 46    64      59                 five-bit tables (up to s = 32)
47 to 64    128     29                 four-bit tables and all other registers
==========  ======  =================  ======================================

Region 0 starts at word 3808 and region 1 at word 3952. The assembler gives
each ``.reg`` name the next id and each ``.table`` consecutive ids from an even
id. It refuses a register file in which the first 16 table entries or any
other register would not fit at stride 128, or a full table at stride 64.

A program's own registers are declared between ``.scope NAME`` and
``.endscope``. They take ids after the shared registers, and every scope
starts again at the same id, because only one program runs on a thread at a
time. A name inside a scope is looked up there first and then among the shared
registers. ``.scope NAME smax=S`` states the largest s the program runs at, and
the limits above are then checked at the stride of that s.

Start banks are chosen by graph colouring. Operands of one instruction weigh
most, and array and ALU instructions within four instructions of each other,
which may overlap, weigh less. Every entry of a table has the table's bank, so
the bank sequence of a window access does not depend on the window. The
assembler report lists every pair of operands of one instruction with equal
start banks and every operand whose offset makes its bank depend on s. The
current programs have no equal-bank pair and three offset operands.

A register that the array reads over s+3 rows must have zero in every word that
the last writer did not write, which the programs keep by writing s+3 words or
by using registers that are still clear.

Scoreboard
==========

The scoreboard keeps, for each of the 64 register ids, a pending bit, a count
of words written and the target count of its last writer. The array and ALU
write strobes are registered with their register id and counted one cycle
later, so a register is seen complete three cycles after its last write.
Thread services write through the thread port, which is not counted. They block
and wait for both units to be quiet, so their registers are always complete.

The target of each writer is listed below. Every pass of a multi-pass ALU
operation writes all of D, so only the last pass leaves the final value.

=============================================  ==============================
Writer                                         Target (words written)
=============================================  ==============================
MM, MMX                                        s + 3
MUL                                            rows + words
COPY, SETW, ADD, SUB, SEL                      words
SUBADD, MODSUB, HALVE, CSUB                    2 x words
MODADD, MODDBL                                 3 x words
N0                                             2
CMPLT, ISZERO, BIT, EXT, BITLEN, MLOAD         none
=============================================  ==============================

An instruction issues when each source register is complete and its
destination is complete. An ALU destination also waits while an array
operation issued since the array was last quiet reads it, and an array
destination likewise for the ALU. Within one unit the order of issue protects
such registers.

An MM, MMX or MUL may start before its sources are complete when their last
writer was an array train of one or two operations. The array streams B at one
word per slot and A at one digit per row. A one-operation train writes its
result at one word per slot, so its consumer may start once two words are
written. A two-operation train writes each result at one word per two slots,
so its consumer waits for half the words plus two. Results of ALU operations,
of longer trains and of the operations collected into a train before its last
are waited for in full, except that the first result of a two-operation train
becomes eligible when the train issues. A unit counts as
quiet when its idle output is high and it took no issue in the last three
cycles. This status, the ALU flag and the extract value are registered before
any control decision uses them, which adds one cycle.

Programs
========

Every program begins with its SYS_LOAD requests in input-buffer order and ends
with SYS_STORE and SYS_END. The entry points are listed below.

========  =============  =====================================================
Address   Label          Job
========  =============  =====================================================
0         entry          dispatch on the opcode; other opcodes give
                         UNSUPPORTED after SYS_EXEC
11        modexp         MODEXP, base B, exponent in region 0, modulus N
22        dh             DH, as MODEXP plus two SYS_RAND words (k into K, k'
                         into C)
42        modmul         MODMUL, a in B, b in C
53        modadd         MODADD
62        modsub         MODSUB
71        modred         MODRED, a in region 0
86        check_n        EVEN_MODULUS when bit 0 of N is clear
89        check_bc       OPERAND_RANGE unless B < N and C < N
96        prep           n0', N^, both modulus entries, R^2
113       expo_e         fixed-window exponentiation by the public exponent
133       expo_x         fixed-window exponentiation by the blinded exponent
281       ecdh           ECDH, inline curve or KEY_SLOT, input point or
                         GEN_POINT
343       ecdsa_sign     ECDSA_SIGN, inline curve and key or KEY_SLOT
412       ecdsa_verify   ECDSA_VERIFY
523       slot_prep_ecc  ECC branch of SLOT_PREP
556       ladder         blinded Montgomery ladder over pairs A and B
732       fermat_p       inversion mod p, fermat_n (759) mod n
========  =============  =====================================================

The checks run after SYS_EXEC at a fixed point of each program and end the job
with SYS_END and the status. MODEXP and DH check the base, MODMUL, MODADD and
MODSUB both operands, and MODRED only the modulus.

Modulus constants
-----------------

The prep routine derives n0' with ALU N0, N^ = n0' x N with a two-row MUL, and
loads N^ into modulus entry 0 (for MM) and N with n0' into entry 1 (for MMX).
R^2 mod N, with R = 2^(64(s+3)), is built at the modulus' own word count
e = ceil(b/64), b the bit length of N from BITLEN, because the interface allows
leading zero bytes. It starts from 2^(64(e-1)), which is below N. DBL modular
doublings take it to 2^(64e+d), and 2 x SQR e-row MMX squarings then double d
each time, with d x 2^(2 x SQR) = 64(2s+6-e), so the exponent ends at
2 x 64(s+3). For s = e = 16 this is 86 doublings and 6 squarings.

Exponentiation
--------------

The table holds T[i] = B^i x R mod N (redundant) for i below 2^w, with T[0]
from MM(R^2, 1). Each window costs w squarings and one MM by T[window], after
EXT of the window at the current bit position and LDWIN. The accumulator starts
at T[0], every window is processed, and MMX by 1 gives the canonical result,
so exponent 0 gives 1 and base 0 gives 0. The public exponent uses w = 2 for E
up to 3 bytes, 3 up to 8, 4 up to 64 or when s > 32, and 5 otherwise. The
blinded exponent uses w = 5 up to s = 32 and 4 above.

DH replaces the exponent x by x + k(p-1) in region 1 and the base b by
b + k'p, with k and k' from SYS_RAND. The result is then correct for a prime p.
A zero exponent with base 0 would give 0 instead of 1, so ISZERO of x and SEL
choose 1 without a branch.

MODRED
------

MODRED splits a (E <= 2L bytes) into c0, the low s+2 words, and c1 above them,
so both stay below the array's redundant bound. With W = 2^(64(s+2)) it forms
W R^2 mod N from a register holding W, and then a R mod N = MMX(c0, R^2) +
MMX(c1, W R^2), and a mod N by MMX with 1.

Elliptic curves
---------------

ECDH, ECDSA_SIGN and ECDSA_VERIFY share one source file (``ucode/ipk_ecc.uc``,
scope ``ecc``). Field elements are kept in Montgomery form for p in redundant
form below X, and values modulo n use modulus entries 2 (scaled, for MM) and
3 (for MMX). The constants of n come from a copy of the prep routine
(``prep_n``).

A scalar multiplication is a Montgomery ladder over projective coordinates
with the complete formulas for any a of Renes, Costello and Batina (Complete
addition formulas for prime order elliptic curves, section 3.1, algorithms 1
and 3). One step doubles one ladder point and adds both, with 33 products and
38 additions or subtractions. The products are packed into ten trains of up
to four, in an order chosen by list scheduling along the critical path and
then improved against the assembler's schedule. The ladder takes 64(s+1)
steps, enough for k + tn with a 64-bit t from one entropy word, and starts
from R0 = (0 : Z : 0) and R1 = (xZ : yZ : Z) with Z from s entropy words.
The same step serves every curve. A variant with the a = -3 formulas
(algorithms 4 and 6) was scheduled as well and ran slower on the real units,
so it is not in the ROM.

The two ladder points are held in two register pairs per coordinate (XA, YA,
ZA and XB, YB, ZB). A step reads the point to double through PAIR operands of
one pair and writes the double into entry 0 and the sum into entry 1 of the
other pair, so the steps alternate between the pairs. After a step with bit
b, R0 is entry b of the new pair. The next step must therefore double entry
b xor b' for its own bit b', which XSWAP provides from the flag of BIT. No
register is written through a secret address, and every secret read waits on
both registers of its pair.

A difference A - B is taken as A - B + M with SUBADD, where M is 2^(64(s+2)+8)
rounded down to a multiple of p. M lies above every value a formula subtracts
(below 8 MM results), and the step's outputs stay below 129 MM results, far
inside the bound of 2^15 results. This was checked by interval arithmetic over
the step's operation list.

ECDH takes its point from the input buffer, or G with GEN_POINT. With
KEY_SLOT, ECDH and ECDSA_SIGN read p, a, b, n, Gx, Gy and d with SYS_KEY at
the word offsets of the ECC slot layout and load only the other operands.
They still derive the constants of p and n themselves. The ECDSA nonce takes
s + 1 entropy words reduced mod n, and a signature keeps the blinding, the
random Z and the curve check with a slot key as well. ECDSA_VERIFY runs two
unblinded ladders with Z = 1, for u1 G and u2 Q, and adds the results with
one step from pair B with swap 0, whose sum output covers equal points and
the point at infinity.

The ECC branch of slot preparation (``slot_prep_ecc``) reads p and n from
the slot, runs prep and prep_n, and writes n0' and R^2 of both with SYS_KPUT
into the prepared area at words 192, 194, 206 and 208.

Z^-1 mod p and k^-1 mod n are Fermat inversions with four-bit windows over all
s words of p - 2 or n - 2, so the trace depends on s alone. The ECDSA digest
is shifted right by 8E - bits(n) bits when it is longer than n, with HALVE
against a zero register. LDCX loads the shift count from BITLEN of n.

The checks of each program are listed below, in the order they run. Each ends
the job with SYS_END and writes nothing.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Job
     - Checks and status
   * - ECDH
     - p odd (EVEN_MODULUS), then Px and Py below p and on the curve
       (INVALID_POINT), then d in [1, n-1] (SCALAR_RANGE), then the product
       not at infinity and on the curve (FAULT)
   * - ECDSA_SIGN
     - p and n odd (EVEN_MODULUS), then d in [1, n-1] (SCALAR_RANGE), then G
       on the curve (INVALID_POINT), then kG not at infinity (SIG_ZERO), then
       kG on the curve (FAULT), then r and s not zero (SIG_ZERO)
   * - ECDSA_VERIFY
     - p and n odd (EVEN_MODULUS), then Q below p and on the curve and G on
       the curve (INVALID_POINT), then r and s in [1, n-1], the sum not at
       infinity and its x equal to r mod n (VERIFY_FAIL)

Static schedule
===============

The assembler walks each program through the ALU lane's cycle formulas and
the array's measured row spacing and latency (first result word 2 x rows x
spacing + 24 cycles after the rows start, 32 + 2s for MMX). The table below
lists its execute-cycle estimates (SYS_EXEC to SYS_END) next to the counts
measured on the real array, ALU lane and operand memory by the core testbench.

=========  ===  =====  ========  =========  ========
Job        s    E      Products  Estimate   Measured
=========  ===  =====  ========  =========  ========
MODEXP     32   3      48        19,934     19,797
MODEXP     16   3      48        10,962     10,789
MODEXP     32   256    2,500     605,962    not run
DH         16   32     1,350     197,026    198,156
DH         32   256    2,580     624,852    627,252
DH         64   512    5,231     3,672,838  not run
MODMUL     32   256    9         10,678     10,568
MODRED     32   512    12        13,094     12,787
MODADD     32   256    0         166        171
ECDH       4    0      10,927    251,498    358,709
ECDSA_S    4    32     11,277    278,644    385,748
ECDSA_V    4    32     21,875    502,835    717,797
ECDH       9    0      21,887    840,247    1,111,467
ECDSA_S    9    66     22,637    919,390    1,191,265
ECDSA_V    9    66     43,795    1,680,402  2,223,446
=========  ===  =====  ========  =========  ========

The ECC rows are P-256 and P-521 (ECDSA_S and ECDSA_V stand for ECDSA_SIGN and
ECDSA_VERIFY). The assembler puts one ladder step at 611, 698, 866 and 1,187
cycles for s = 3, 4, 6 and 9, and the real units take about 1,000 cycles at
s = 4, because the estimate leaves out the banks the lane loses to the array.
A P-256 signature therefore takes about 386,000 execute cycles.

A 2048-bit MODEXP with a 17-bit exponent therefore takes about 20,000 cycles
and a 2048-bit DH with a 256-byte exponent about 627,000 cycles, of which
about 240 cycles per dependent MM are the array's latency. The DH of 4096 bits
ran only on the behavioral models (3,683,000 cycles). The full table for
all sizes is written by the assembler to ``build/seq/schedule.txt``.

Assembler
=========

``ucode/ipk_asm.py SOURCE.uc [MORE.uc ...] --rom OUT.sv [--report FILE]``
joins its sources, assembles them from address 0, and writes the ROM and the
report (register map, entry points, bank conflicts and schedule). ``make
ucode`` regenerates ``rtl/ipk_ucode_rom.sv``, and ``make test-seq`` fails when
the committed ROM differs from a fresh assembly.

A source line is a label (``name:``), a directive or an instruction with
``key=value`` operands, and ``;`` starts a comment. The directives are
``.reg`` names, ``.table`` name entries, ``.region`` name index and
``.rep`` variable first last ... ``.endrep``, which repeats its lines with
``{expression}`` replaced. An operand is a register, ``T[i]``, ``T[win]``,
``T[swap]`` or a region, with an optional ``+SM1``, ``+S2`` or ``+S3`` offset.
A window or pair destination is refused, because the scoreboard could not
complete the register that was not written.

Verification
============

``make test-seq`` runs the benches below with vector seed 7 and simulator seed
1, in about six minutes on a shared machine, most of them in the ECC jobs of
the core bench. The core bench leaves out the 2048-bit DH pair by default.
``LONG=1`` adds s = 64, a 256-byte exponent for the 2048-bit DH and five
more curves. Expected results come from Python integers
(``dv/seq/gen_vectors.py``), and for the curves it has also from the
cryptography package. Every job runs as a pair with equal public inputs
on two sequencers started in the same cycle, and the pair must end with equal
execute counts.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Bench
     - Content
   * - ``tb_seq``
     - both sequencers on behavioral models of the array, ALU lane, memory and
       thread written from the interface definitions. The array model checks
       that every operand word was written before the cycle it is streamed,
       the redundant bound and that MMX's B is below N. The ALU model writes
       an inverted value in every pass but the last.
   * - ``tb_core``
     - both sequencers on the array, both ALU lanes and both operand memories,
       with a thread model that loads and stores through the thread port
   * - features
     - both benches with a ROM assembled from ``dv/seq/feat.uc`` ahead of the
       shipped programs, for two- and four-operation trains and a register
       pair selected by a secret bit

The cases are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Content
   * - Sizes
     - s = 2, 4, 16 and 32 (L = 16, 30, 125, 256), 64 with ``LONG=1``
   * - Primitives
     - MODMUL, MODADD, MODSUB with random operands, N-1 and 0, MODRED with
       E = 2L, L/2 and a = n(2^64 - 1) - 1
   * - MODEXP
     - exponent 65537, random exponents of 1, 6, 64, 65 and L bytes (every
       window width), exponents 0 and 1, bases 0, 1 and N-1, 0^0
   * - DH
     - random prime p and exponent, exponents 0 and 1, bases 0, 1 and p-1,
       and a 2048-bit pair with different exponents
   * - Short moduli
     - a zero top word and a 17-byte modulus in a longer field, for MODMUL,
       MODEXP, MODRED and DH (DH up to s = 4, all with ``LONG=1``)
   * - Errors
     - even modulus (MODEXP, MODMUL), base = N, b = N+1, opcode MODINV
   * - Abort
     - abort during set-up, during a service, with the ALU busy and with the
       array busy; acknowledge, quiet units and no later issue required
   * - Features
     - 2- and 4-operation MM and MMX trains feeding consumers of one and two
       operations, and a pair selected by bit 0 of an entropy word whose
       second register is still being written at the read, with both values
       of the bit within one pair, and ``slot_prep_ecc`` on P-256, P-521 and
       secp256k1 slot images, whose SYS_KPUT words are checked
   * - Elliptic curves
     - ECDH (input point and GEN_POINT), ECDSA_SIGN and ECDSA_VERIFY on P-256
       and P-521, and with ``LONG=1`` also on P-192, P-224, P-384, secp256k1
       and brainpoolP256r1 (``dv/seq/gen_ecc.py``, curves typed in
       ``dv/seq/ecc_curves.py``). Scalars 1, n-1, 0 and n, points off the
       curve or with x = p + 1, digests longer and shorter than n, a nonce
       giving r = 0 (G = (0, y) on a curve over the field of P-256, with t = 0
       and k = 1 from the bench's entropy) and one giving s = 0 (d = -e/r),
       a flipped bit in an array result during the ladder (FAULT, behavioral
       bench only), signatures that verify, fail, sum to a doubling or to
       infinity, s = n, Q off the curve, and ECDH and ECDSA_SIGN with
       KEY_SLOT, whose curve and scalar the thread models serve by SYS_KEY
       from a slot image. A job with an error status must store nothing. The core bench runs the edge
       cases at P-256 only.

The RTL passes Verilator ``--lint-only -Wall`` and slang without warnings, and
both benches also build with Verilator ``--binary --timing --assert``. The
behavioral bench also passed once with every register of the sequencer
started from random values (before the ECC programs). Not covered: the CSUB
operation (no program uses it) and abort in the core bench, whose thread
model has no abort.
