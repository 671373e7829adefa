Interface
=========

This page specifies what you see at the ports and in the registers of
``jw_rxdsp``. The arithmetic and the pipeline timing behind them are in
:doc:`spec`.

Ports
-----

Every input is sampled on the rising edge of ``clk``. Every output comes from
a flop, except ``pready``, ``pslverr`` and ``prdata``, which also depend on
``psel``, ``penable``, ``pwrite``, ``pwdata`` and ``pstrb`` of the same cycle
(``paddr`` reaches them only through flops loaded in the setup phase).

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - 368.9 MHz clock
   * - ``rst_n``
     - in
     - 1
     - data-path reset, asynchronous, active low
   * - ``presetn``
     - in
     - 1
     - register-block reset, asynchronous, active low
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``paddr``
     - in
     - 14
     - byte address, bits 1:0 ignored
   * - ``pwdata``
     - in
     - 32
     - write data
   * - ``pstrb``
     - in
     - 4
     - write byte strobes
   * - ``pprot``
     - in
     - 3
     - accepted and ignored
   * - ``pready``, ``pslverr``
     - out
     - 1
     - APB4 response
   * - ``prdata``
     - out
     - 32
     - read data, 0 when not a completing read
   * - ``adc_valid``
     - in
     - 1
     - ``adc_data`` holds a word
   * - ``adc_data``
     - in
     - 6*N_LANES
     - lane ``i`` at bits ``6i+5:6i``, two's complement, lane 0 earliest
   * - ``afe_gain_code``
     - out
     - 6
     - AGC gain command, higher is more gain
   * - ``pi_code``
     - out
     - 7
     - interpolator code, 128 steps per UI, higher samples later; changes by
       at most 6 steps modulo 128 per cycle, except when both reset pins are
       low together, which clears it at once
   * - ``adc_skew_est``
     - out
     - 8*N_LANES
     - per-sub-ADC timing-error estimate ``SKEW[i]`` of the last skew
       window at bits ``8i+7:8i``, two's complement, positive when sub-ADC
       ``i`` samples late, 0 after a word that the skew estimator did not take
   * - ``out_valid``
     - out
     - 1
     - ``out_data`` holds a word
   * - ``out_data``
     - out
     - 2*N_LANES
     - lane ``i``: Gray MSB at bit ``2i``, LSB at ``2i+1``; bit 0 is earliest
   * - ``cdr_lock``
     - out
     - 1
     - CDR lock detector
   * - ``irq``
     - out
     - 1
     - OR of the enabled sticky interrupt bits

``pi_code`` steps are taken modulo 128: a change from ``c`` to ``c'`` is the
step ``((c' - c + 64) mod 128) - 64``. The sampling and word clocks both come
from the interpolator, so a wrap moves the phase by one step like any other
change.

Resets
------

Each reset pin passes through a synchronizer (``jw_reset_sync``). When one
reset acts alone, both its assertion and its release are synchronous: the
internal reset asserts at the second rising edge after the pin falls and ends
at the second rising edge after the pin rises. The first cycle after that edge
accepts an access or a valid word. When both pins are low together, as at
power-up, every internal reset asserts at once.

.. list-table::
   :header-rows: 1

   * - Reset
     - What it returns to reset values
     - What keeps running
   * - ``rst_n`` alone
     - every loop, estimator, counter, per-lane value, pipeline flag, active
       bank, swap in flight, pending bank restore and status of the data
       path; ``out_valid`` drops and ``adc_valid`` is ignored
     - registers and shadows keep their values, and APB accesses to them
       complete; ``pi_code`` holds its value
   * - ``presetn`` alone
     - configuration, shadows, committed banks, interrupt status and enable
     - the data path runs on with its active banks, staging copies and
       pending bank restores, and
       its loop controls take the default configuration; PREADY stays low,
       so no APB transfer completes, until the internal reset has ended
   * - both
     - everything, including the phase accumulator and ``pi_code``
     -

On release of ``rst_n`` the data path loads its active banks from the
committed banks, as a swap of both banks does (see :doc:`spec`, Banks and
swaps).

An APB access that meets a reset ends as the table below gives. A cycle "of"
a reset is a cycle in which its internal synchronized reset is asserted. The
data-path state that APB reaches is the per-lane arrays, ``TAP_ACTIVE``,
``THR_ACTIVE``, ``STATUS``, ``AGC_CODE``, ``BL_VALUE``, every counter of the
data path (``*_CNT``, ``MON_LIMIT_CNT``, ``MON_DET_CNT``), ``CDR_FREQ``,
``CDR_PHASE``, ``CDR_FD_STATUS``, ``SEARCH_STATUS``, ``MON_CMD`` and the
monitor results from ``MON_HIST_DATA`` on. Every other register, ``SWAP`` and
``IRQ_STATUS`` included, is register-block state. The
register that holds level updates off for a waiting threshold swap request is
loaded in the setup phase and cleared by ``presetn``, and the shadows return
to their reset values, so a ``SWAP`` write that meets ``presetn`` is ended
with an error instead of being carried out.

.. list-table:: Accesses across a reset
   :header-rows: 1

   * - Case
     - Outcome
   * - Access phase held across ``presetn``, other than a ``SWAP`` write
     - completes as if its access phase started in the first cycle after the
       reset ends (a per-lane read in the third cycle), and a write lands on
       the reset values
   * - ``SWAP`` write with its setup phase or any cycle of its access phase
       in a cycle of ``presetn``, whatever the bits written, the banks in
       flight, a level update in flight and ``rst_n``
     - completes with PSLVERR in the first cycle after the ``presetn`` reset
       ends; no committed or staging copy changes, no word is marked, and
       the request never holds off a level update
   * - Access whose setup phase is in the first cycle after ``presetn`` ends
     - completes normally
   * - Access to data-path state, not errored, with any cycle of its access
       phase in a cycle of ``rst_n`` before it completes
     - waits in PREADY while ``rst_n`` is asserted and completes as if its
       access phase started in the first cycle after the reset ends (a
       per-lane read or one-strobe ``GAIN`` write in the third cycle)
   * - Swap request of either bank or both waiting in PREADY when ``rst_n``
       asserts, with ``presetn`` not asserted
     - completes in the first cycle of the data-path reset; it copies the
       shadow into the committed copy, marks no word, and the release load
       carries it to the data path
   * - ``SWAP`` write while ``rst_n`` is asserted and ``presetn`` is not
     - completes at once with no mark; it updates the committed copy, and the
       release load carries it to the data path
   * - Swap request in the first cycle after ``rst_n`` ends
     - takes precedence over the release load and copies the shadow
   * - Swap request within ``OUT_LAT`` cycles after ``rst_n`` ends
     - waits, because the release load is in flight for both banks and
       ``SWAP`` reads 0b11 until it ends

APB
---

The block is an APB4 slave of 32 bits on ``clk``. A write completes in the
first cycle of its access phase, except a swap request of a bank whose swap is
in flight, which waits until that swap ends. A read of a control or status
register completes in the first cycle of its access phase. A read of a
per-lane array (``OFFSET``, ``GAIN``, ``SKEW``) completes in the third cycle
of its access phase. PSLVERR is asserted with PREADY for an address that maps
to no register (including a lane index of ``N_LANES`` or more), for a write
to a read-only register, and for a ``SWAP`` write that meets ``presetn``. An
errored access changes no state and reads 0. It completes in the first cycle
of its access phase, except a ``SWAP`` write that meets ``presetn`` (see
Resets).
Writes honour PSTRB byte by byte. For a command register (``SWAP``,
``IRQ_STATUS``) the command bits come from byte 0, and a byte without its
strobe counts as zeros. A counter clears on any write, even with no strobe.
``AGC_CODE`` is written only when ``PSTRB[0]`` is set.

A per-lane field takes bits 7:0 from byte 0 and bit 8 from byte 1. ``OFFSET``
and ``SKEW`` are written only when ``PSTRB[0]`` is set, and complete in the
first access cycle. A ``GAIN`` write with both strobes completes in the first
access cycle. A ``GAIN`` write with exactly one of ``PSTRB[1:0]`` reads the
lane, keeps the byte without its strobe, and completes in the third access
cycle like a read. A per-lane write with neither strobe changes nothing.

Shadow registers read back zero-extended. ``THR_ACTIVE`` sign-extends the
levels, the threshold offsets and ``tau``, and zero-extends ``alpha`` and the
mode bit. An event sets its ``IRQ_STATUS`` bit at the end of the cycle in which it
happens. ``irq`` is 1 in exactly the cycles in which ``IRQ_STATUS`` and
``IRQ_ENABLE`` read a bit set in common, so it rises in the cycle after an
event and follows an ``IRQ_ENABLE`` write or a clear in the cycle after it.
Every 32-bit counter stops at 2^32-1. A
``GAIN`` write with one strobe keeps the other byte as it was in its first
access cycle. An access to data-path state waits through the data-path reset
(see Resets).

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Shadow write in the cycle of a swap request of the same bank
     - impossible on one APB port; a shadow write after the swap request
       changes only the shadow
   * - Second swap request of a bank while its swap is in flight
     - waits in PREADY; completes in the first cycle the bank is idle
   * - Swap requests of both banks in one write
     - one mark on the same word for both banks; waits while either is in
       flight
   * - Adaptive update meeting a swap at a consumer
     - the marked load wins and the update, which carries the old epoch, is
       dropped
   * - Write of an adaptation register while the adaptation runs
     - the new value applies from the next cycle; each field is used in the
       cycle that :doc:`spec` names for it, so a word in the adaptation
       pipeline can see fields of two writes
   * - Adaptive update in the cycle of a marked load at the FFE
     - the marked load wins and the update is dropped, whatever its epoch
   * - Threshold swap request while the level adaptation has an update ready
     - the request wins when its access phase includes the cycle of the
       update, which is then not issued, and it completes in the first cycle
       the threshold bank is idle; a request whose setup phase is in the cycle
       of the update or later waits in PREADY until that update has left the
       output unit (:doc:`spec`, Updates)
   * - Level update meeting a threshold swap mark in flight
     - never issued while the swap is in flight; a candidate from the
       accumulators before the swap carries the old epoch and is dropped, so
       the swapped bank stands until the reloaded accumulators change a value
   * - Level update and ``rst_n``
     - none is issued during the reset; an update in flight is lost with its
       mark, and the release load brings back the committed bank, so the
       adapted levels and ``alpha`` are lost
   * - ``presetn`` while the level adaptation runs
     - the configuration returns to its defaults, which turns the adaptation
       off; an update in flight completes, and the tables keep the adapted
       levels and ``alpha`` until the next threshold swap
   * - ``LEVEL_UPD_CNT`` write in a cycle where an update is issued
     - the clear wins and that update is not counted
   * - ``ALPHA`` write while the alpha search runs or holds
     - the write changes only the shadow; the search goes on with its own
       value until a threshold swap
   * - Threshold swap while the alpha search runs or holds
     - the swapped bank reaches the tables as usual, and the search returns
       to PRE when the marked word reloads the level accumulators; it runs
       again from the swapped ``alpha`` (limited to ``alpha_max``) in the
       first cycle with ``cdr_lock`` set after that
   * - ``alpha_freeze`` set while the alpha search runs
     - the search keeps ``alpha`` and counts nothing, a compare in flight is
       dropped, and clearing the bit starts the block in progress again; in
       HELD the bit changes nothing
   * - Tap swap while the alpha search runs
     - the marked word restarts the start count and the block in progress,
       so ``start_words`` words pass before the next block; ``alpha``, the
       reversal count and a compare in flight are kept; in HELD nothing
       changes
   * - ``search_enable`` or ``alpha_enable`` cleared while the search runs
       or holds
     - the search returns to PRE at the end of the cycle after the write;
       with ``alpha_enable`` still set, the sign-sign rule starts from the
       last value of the search and ``c[5]`` holds again
   * - ``ALPHA_SEARCH`` or ``ALPHA_SEARCH_TIME`` write while the search runs
     - each field applies from the next cycle; a shorter start, settle or
       block ends on the next counted word, and a ``lag_bias`` written during
       a compare is used if the compare has not yet formed ``g``
   * - ``alpha_max`` lowered below the search value
     - the search value is ``alpha_max`` from the next cycle, and the block
       waits for it to reach the tables
   * - Loss of lock while the alpha search runs or holds
     - in RUN the block in progress restarts and a compare in flight is
       dropped, ``alpha`` and the reversal count are kept; in HELD nothing
       changes; the levels and ``alpha`` hold while ``captured`` is clear
   * - Bank restore or first capture of the CDR
     - the alpha search returns to PRE at the end of the cycle of the
       request, and the restored bank reloads ``alpha`` when its mark
       reaches the level accumulators
   * - APB write of ``AGC_CODE`` in a cycle where the AGC steps
     - the write wins and the clip run restarts; the AGC steps once every
       ``2**agc_window`` clipped words again until its next complete window,
       and a step that ends an overload run still sets ``AGC_OVERLOAD``
   * - Write of ``AGC_OVERLOAD`` during a clip run
     - the run is compared with the new value from the next cycle, so a run
       that already exceeds it steps the gain on its next clipped word
   * - Counter write in a cycle where the counter increments
     - the clear wins and that increment is lost
   * - Per-lane write in a cycle where S2 uses the lane
     - S2 uses the old value; the new value applies from the next cycle
   * - Per-lane write in the cycle in which an estimator updates the same
       lane and value
     - the write wins, and the accumulator restarts from the written value
       with a zero fraction, while other lanes and values update as usual
   * - ``SKEW`` write in the cycle in which a skew window closes
     - the write wins over that window's estimate and the window sum keeps
       only the rounding remainder;
       ``adc_skew_est`` shows the written value from the next cycle if the
       estimator took the word of that cycle, and 0 otherwise
   * - ``GAIN`` write with one strobe while the gain estimator runs
     - the unstrobed byte comes from the first access cycle, so estimator
       updates of that lane at the end of the first and second access
       cycles are lost
   * - Write of ``EST_CTRL`` or ``EST_*_CFG`` while words are in the
       estimators
     - each word uses the fields as they are in its cycle ``t_m + 11``
   * - Read of a live value (``TAP_ACTIVE``, ``CDR_FREQ``, counters)
     - the value as it was in the cycle the access completes, or in its
       first cycle for per-lane arrays
   * - Write of a CDR register while the loop runs
     - each word uses ``cdr_hold_sat`` and ``lock_e_thr`` as they are in its
       cycle ``t_m + 10`` and the loop fields as they are in its cycle
       ``t_m + 14`` (:doc:`spec`, CDR)
   * - Write of a field of ``CDR_FD_CTRL``, ``CDR_FD_TURN`` or
       ``CDR_FD_CAPTURE`` while the frequency detector runs
     - a write that changes a value restarts the detector at gear 0 in the
       first cycle that sees it; a write of the value held changes nothing
   * - Tap or threshold swap or bank restore during acquisition or in a
       capture window
     - the phase detector takes the new tables at the marked word, and the
       marked word restarts the frequency detector at gear 0, so its means
       and ``Qpeak`` never mix two banks
   * - Interrupt event in the cycle of a write-1-to-clear of the same bit
     - the bit stays set
   * - Bank restore of the CDR while the bank is in flight
     - the restore stays pending and is taken in the first cycle the bank
       is idle; ``SWAP`` then reads the bank in flight until the marked word
       is in the output register
   * - Swap request completing in the cycle in which a pending restore of
       the bank would be taken
     - the swap wins, copies the shadow and clears the pending bit
   * - Restore request of the CDR in the cycle in which a bank's restore is
       taken or its swap request completes
     - the bank stays pending and is restored once more after that mark
   * - Swap request while a restore is in flight
     - waits in PREADY, as behind a swap
   * - Swap request waiting in PREADY while a restore of its bank is
       pending
     - the restore is held back; the request completes in the first cycle
       its banks are idle, copies the shadow and clears the pending bits
   * - Level update and a pending threshold restore
     - no update is issued while the restore is pending
   * - ``rst_n`` or ``presetn`` with a restore pending
     - ``rst_n`` clears the pending bits; ``presetn`` leaves them and the
       in-flight state, so the restore still takes place and copies the
       committed banks as the reset left them, which are the defaults
   * - ``MON_CMD`` start in the cycle in which a word is accumulated
     - the start wins and that word is not in the new window
   * - ``MON_CMD`` stop in the cycle in which a word is accumulated
     - the word is in the window, which then ends
   * - Read of a monitor result in the cycle in which it is updated
     - the value before the update
   * - ``MON_WORDS`` written during a window
     - used from the next accumulation; a value at or below ``MON_WORD_CNT``
       ends the window at the next valid word
   * - Start or clear while ``done`` is pending after a window end
     - ``done`` stays clear
   * - ``MON_HIST_DATA`` read after a ``MON_HIST_SEL`` write
     - returns the newly selected bin, because the setup cycle of the read
       separates the two access phases
   * - ``presetn`` during a window
     - the window runs on with the default monitor configuration

Registers
---------

Addresses are byte offsets. Access types: RW read-write, RO read-only
(PSLVERR on write), W1C write 1 to clear, CNT a counter that any write clears,
CMD a command that reads its status. Fields not listed read 0 and ignore
writes.

.. list-table:: Control and status
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Fields (reset)
   * - 0x000
     - ``ID``
     - RO
     - 31:0 0x4A570001
   * - 0x004
     - ``BUILD``
     - RO
     - 0 MLSE_EN, 1 MON_EN, 15:8 MLSE_WARM, 23:16 MLSE_LOOK
   * - 0x008
     - ``LANES``
     - RO
     - 15:0 N_LANES
   * - 0x00C
     - ``SCRATCH``
     - RW
     - 31:0 (0)
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0 LOCK_LOST, 1 FREQ_LIMIT, 2 PRBS_LOS, 3 AGC_OVERLOAD (0)
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 3:0 (0), one enable per ``IRQ_STATUS`` bit
   * - 0x018
     - ``STATUS``
     - RO
     - 0 cdr_lock, 1 captured, 2 frequency integrator at its limit in the
       loop update of the cycle before, 3 PRBS in sync, 4 tracking (the detector form, 1 for the
       tracking form and 0 for the acquisition form; 0 during the data-path
       reset and in the cycle after it, and then 1 while cdr_acq_enable is
       clear)
   * - 0x020
     - ``SWAP``
     - CMD
     - 0 tap bank, 1 threshold bank: write 1 to request, read 1 while a swap
       or a bank restore is in flight (bit 1 also while a level update is in
       flight)

.. list-table:: ADC front, AGC and baseline
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Fields (reset)
   * - 0x040
     - ``EST_CTRL``
     - RW
     - 0 offset enable, 1 gain enable, 2 skew enable, 4 offset freeze, 5
       gain freeze, 6 skew freeze (0)
   * - 0x044
     - ``AGC_CTRL``
     - RW
     - 0 agc_enable (0), 1 agc_freeze (0), 2 agc_hold_sat (1), 7:4
       agc_window (4), 10:8 agc_step (1)
   * - 0x048
     - ``AGC_TARGET``
     - RW
     - 5:0 agc_target (32), 13:8 agc_tolerance (2), mean ``|x|`` per sample
   * - 0x04C
     - ``AGC_CODE``
     - RW
     - 5:0 code (32); reads the live code
   * - 0x050
     - ``BL_CTRL``
     - RW
     - 0 bl_enable (0), 1 bl_freeze (0), 2 bl_hold_sat (1), 7:4 bl_shift (4)
   * - 0x054
     - ``BL_VALUE``
     - RO
     - 19:0 ``B``, sign-extended
   * - 0x058
     - ``ADC_SAT_CNT``
     - CNT
     - 31:0 full-scale samples in valid words
   * - 0x05C
     - ``FFE_SAT_CNT``
     - CNT
     - 31:0 clipped ``y`` lanes in valid words
   * - 0x060
     - ``ERR_SAT_CNT``
     - CNT
     - 31:0 clipped ``e`` lanes in valid words
   * - 0x064
     - ``SAT_LANE_LIMIT``
     - RW
     - 8:0 sat_lane_limit (36), marked lanes a word may have before the
       loops with their hold bit set hold on it
   * - 0x068
     - ``EST_OFFSET_CFG``
     - RW
     - 2:0 step (0), 11:8 dec (0)
   * - 0x06C
     - ``EST_GAIN_CFG``
     - RW
     - 2:0 step (0), 11:8 dec (0)
   * - 0x070
     - ``EST_SKEW_CFG``
     - RW
     - 2:0 step (0), 11:8 dec (6), the window is ``2**dec`` eligible words,
       and ``SKEW`` is the window mean
   * - 0x074
     - ``AGC_OVERLOAD``
     - RW
     - 15:0 overload_run (2048), clipped words in a row that the AGC holds
       on after its first complete window before it steps the gain down

.. list-table:: Banks
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Fields (reset)
   * - 0x100 + 4k
     - ``TAP_SHADOW[k]``, k = 0..23
     - RW
     - 8:0 tap (128 for k = 4, else 0)
   * - 0x180 + 4k
     - ``TAP_ACTIVE[k]``
     - RO
     - 8:0 live tap of the FFE, sign-extended
   * - 0x200 + 4a
     - ``LEVEL[a]``, a = 0..3
     - RW
     - 7:0 level (-48, -16, 16, 48)
   * - 0x210 + 4j
     - ``TOFF[j]``, j = 0..2
     - RW
     - 7:0 threshold offset, or threshold in manual mode (0)
   * - 0x21C
     - ``ALPHA``
     - RW
     - 5:0 alpha (0)
   * - 0x220
     - ``TAU``
     - RW
     - 7:0 signed offset of the tracking-form zero of the CDR (0)
   * - 0x224
     - ``THR_MODE``
     - RW
     - 0 manual thresholds (0)
   * - 0x280 to 0x2A4
     - ``THR_ACTIVE``
     - RO
     - the active threshold bank, same layout as 0x200 to 0x224,
       sign-extended

.. list-table:: Adaptation
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Fields (reset)
   * - 0x300
     - ``ADAPT_CTRL``
     - RW
     - 0 ffe_adapt (0), 1 level adaptation (0), 2 alpha adaptation (0),
       11:8 step shift s (10), 15:12 decimation shift D (2), 23:16 leakage
       shift L (0)
   * - 0x304
     - ``ADAPT_FREEZE``
     - RW
     - 23:0 per-tap freeze of c[k] at bit k (0); c[5] also holds while
       alpha adapts by its sign-sign rule, with the alpha search in PRE, and
       an unfrozen c[5] follows every step of the search
   * - 0x308
     - ``ADAPT_LANES``
     - RW
     - 7:0 first lane (0), 15:8 lane stride (0); lane set of the taps
   * - 0x30C
     - ``ADAPT_ANCHOR``
     - RW
     - 8:0 signed main-cursor anchor c[4] (128)
   * - 0x310
     - ``LEVEL_MEAN``
     - RW
     - 7:0 programmed level mean, signed (0)

The level adaptation uses ``ADAPT_CTRL`` bits 1 and 2, ``LEVEL_MEAN`` and the
registers below. Their arithmetic is in :doc:`spec`, Level adaptation and
table updates. ``ADAPT_LANES`` and ``LEVEL_LANES`` follow one rule: lane ``i``
is in the set when ``i`` is at least the first lane and ``i`` minus the first
lane is a multiple of the stride, a stride of 0 acting as 1.

.. list-table:: Level adaptation
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Fields (reset)
   * - 0x314
     - ``LEVEL_CTRL``
     - RW
     - 3:0 level_shift (8), 7:4 alpha_shift (10), 10:8 dec_shift (0), 16
       level_freeze (0), 17 alpha_freeze (0), 29:24 alpha_max (48)
   * - 0x318
     - ``LEVEL_LANES``
     - RW
     - 7:0 first lane (0), 15:8 lane stride (0); lane set of the levels
       and alpha
   * - 0x31C
     - ``LEVEL_UPD_CNT``
     - CNT
     - 31:0 table updates issued
   * - 0x320
     - ``ALPHA_SEARCH``
     - RW
     - 0 search_enable (1), 7:4 lag_bias, the bias of the figure in 1/64
       (0 with ``MLSE_EN`` = 1, 6 with ``MLSE_EN`` = 0), 11:8 reversals, the
       reversals before the search holds, 0 acting as 1 (4), 31:16
       start_words, the words that pass before the first block (512)
   * - 0x324
     - ``ALPHA_SEARCH_TIME``
     - RW
     - 15:0 block_words, the measured words of a block, 0 acting as 1
       (139), 31:16 settle_words, the words that open a block unmeasured
       (32)
   * - 0x328
     - ``ALPHA_SEARCH_STATUS``
     - RO
     - 5:0 ``a``, 9:8 state (0 PRE, 1 RUN, 2 HELD), 15:12 reversal count,
       31:16 blocks compared, saturating; 0 while ``rst_n`` is asserted

Before lock ``alpha`` adapts by sign-sign with ``c[5]`` held. At lock the
alpha search takes over and releases ``c[5]``. After ``start_words`` words it
measures the lag-1 correlation of the error in blocks, steps ``alpha`` by
1/64 after every block against the sign of the correlation plus
``lag_bias``/64, moves ``c[5]`` with each step, and holds ``alpha`` once the
steps have reversed ``reversals`` times. Its cycle rules are in :doc:`spec`,
Alpha search. A block counts only words that are valid, decided with the
present ``alpha``, not in flight behind a table change and not over the
saturation lane limit, so it lasts at least ``settle_words + block_words``
words, and the update that brings each new ``alpha`` to the tables adds about
``OUT_LAT`` cycles to it.

The CDR phase detector works on the samples before the FFE. Its word sum is
shifted left by 6 and right by the position of the leading one of the word's
count of transitions, but by at least 3, so the loop gains do not scale with
the lane count or the eye opening. ``TAU`` moves the zero of the tracking
form away from the symmetric point ``h(1) = h(-1)`` of the pulse at the ADC,
toward a larger ``h(-1)`` for a positive value (see :doc:`spec`, CDR). It
never acts in the acquisition form, so a nonzero ``TAU`` moves the phase
when the detector changes form. You must change ``cdr_acq_enable`` only
while ``cdr_enable`` is clear, because setting it on a locked loop returns
the detector to the acquisition form. To start an acquisition, write
``CDR_CTRL`` with ``cdr_acq_enable`` alone and then with ``cdr_enable`` as
well. A single write that sets both leaves the detector in the tracking
form, because the form flag reads 1 while acquisition is off and only a
disabled cycle with acquisition on clears it.

In acquisition the frequency integrator starts from 0 in the first cycle
with ``cdr_enable`` set and is driven by the frequency detector, which runs
while ``cdr_enable`` and ``cdr_acq_enable`` are set, the loop has not
captured and no slew is in progress. The detector starts at gear 0 with
empty state whenever it starts to run. It steps its gear up after windows
with few turns and down after a window with a double quadrant step (at
``fd_last_gear``, with more than 5/16 of the vectors of the window). A
window at ``fd_last_gear`` passes when the pair turned less than one full
turn, with double steps on at most 5/16 of the vectors, and the mean cursor
sum is at least ``fd_q_frac/16`` of the largest seen, where the largest
starts from ``fd_q_floor * 1024``. The detector captures at the
``fd_capture_count``-th passing window. Every window at ``fd_last_gear``
with a full turn or too many double steps takes one passing window back, and
a window that fails the cursor sum alone clears the count of passing
windows. The same
number of windows in a row that would pass but for a lower cursor sum, which
shows a side zero of the detector, slews the phase by ``4 * fd_slew_cycles`` steps
against the learned frequency, and the detector starts again after the slew.
A capture that is not followed by lock within ``capture_timeout`` windows is
dropped, the banks are restored and the phase is slewed in the same way
before the detector starts again. A loss of lock with
``cdr_acq_enable`` set restarts the detector at gear 0 from the present
frequency and holds the taps, levels and ``alpha``. The exact rules are in
:doc:`spec` (CDR).

.. list-table:: CDR
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Fields (reset)
   * - 0x400
     - ``CDR_CTRL``
     - RW
     - 0 cdr_enable (0), 1 cdr_acq_enable (0), 2 cdr_hold_sat (0)
   * - 0x404
     - ``CDR_GAIN``
     - RW
     - 4:0 kp_shift (0), 12:8 ki_shift (8), 20:16 acq_ki_shift (7), the
       integral shift of the acquisition form, 23:21 acq_kp_shift (0), the
       rounded right shift of its proportional term, 26:24 acq_kp_gain (0),
       the left shift of that term, 30:28 kp_gain (0), the left shift of the
       tracking-form proportional term
   * - 0x408
     - ``CDR_TR_MIN``
     - RW
     - 7:0 cdr_tr_min (16)
   * - 0x40C
     - ``CDR_FREQ_LIMIT``
     - RW
     - 22:0 freq_limit (0x042000, 4.125 steps per cycle)
   * - 0x410
     - ``CDR_FD_CTRL``
     - RW
     - 2:0 fd_m_shift (1), the sub-window of gear 0 as a power of two in
       cycles, 6:4 fd_last_gear (4), 11:8 fd_window (4), the window as a
       power of two in sub-windows, 14:12 fd_mean_shift (3), the time
       constant of the running means in sub-windows, 20:16 fd_gain (9),
       the rounded right shift of the drive, 27:24 fd_shift (4), the right
       shift of the mean-removed averages before the cross product
   * - 0x414
     - ``CDR_FD_TURN``
     - RW
     - 15:0 fd_hyst (384), the quadrant hysteresis, 19:16 fd_gear_turns (4),
       the largest net turn count of a window that steps the gear up,
       27:24 fd_capture_count (3), the passing windows that capture and
       the side windows in a row that slew (0 acts as 1)
   * - 0x418
     - ``LOCK_CTRL``
     - RW
     - 4:0 lock_window (7), 15:8 lock_count (3), 23:16 loss_count (4),
       28:24 lock_clip_shift (12), the largest clamp residue of a lock run
       as a power of two in units of ``P`` per informative word
   * - 0x41C
     - ``LOCK_MIN_WORDS``
     - RW
     - 15:0 (64)
   * - 0x424
     - ``LOCK_FREQ_THR``
     - RW
     - 23:0 (8192)
   * - 0x428
     - ``LOCK_E_THR``
     - RW
     - 6:0 lock_e_thr (12)
   * - 0x42C
     - ``LOCK_E_MAX``
     - RW
     - 23:0 lock_e_max (512)
   * - 0x430
     - ``CDR_FREQ``
     - RO
     - 23:0 ``freq``, sign-extended
   * - 0x434
     - ``CDR_PHASE``
     - RO
     - 22:0 phase accumulator
   * - 0x438
     - ``CDR_FD_CAPTURE``
     - RW
     - 3:0 fd_q_frac (7), the smallest mean cursor sum that captures, in
       sixteenths of the largest one seen since the detector started,
       11:8 fd_slew_cycles (11), the cycles of 4 steps in a slew (0 acts as
       1), 23:16 fd_q_floor (125), the starting value of the largest cursor
       sum in units of 1024
   * - 0x43C
     - ``CDR_ACQ``
     - RW
     - 7:0 form_count (2), 15:8 capture_timeout (32), 23:16 relock_timeout
       (96); the timeouts count windows, and 0 never expires
   * - 0x440
     - ``CDR_FD_STATUS``
     - RO
     - 2:0 gear of the frequency detector, 8 the detector took the word of
       the cycle before (0 after every restart, also with ``run`` set), 9 a
       phase slew is in progress; 0 during the data-path reset

.. list-table:: Output and PRBS
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Fields (reset)
   * - 0x500
     - ``OUT_CTRL``
     - RW
     - 0 precode_enable, 1 prbs_gen_enable, 2 prbs_chk_enable (0)
   * - 0x504
     - ``PRBS_ERR_CNT``
     - CNT
     - 31:0 checker mismatches
   * - 0x508
     - ``PRBS_LOS_CNT``
     - CNT
     - 31:0 losses of sync
   * - 0x50C
     - ``PRBS_LOS_THR``
     - RW
     - 8:0 prbs_los_thr (32)

.. list-table:: Per-lane arrays
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Fields (reset)
   * - 0x2000 + 4i
     - ``OFFSET[i]``, i < N_LANES
     - RW
     - 6:0 offset (0) in eighths of an LSB, sign-extended on read
   * - 0x2800 + 4i
     - ``GAIN[i]``
     - RW
     - 8:0 gain (256)
   * - 0x3000 + 4i
     - ``SKEW[i]``
     - RW
     - 7:0 skew (0), timing-error estimate of the last skew window,
       sign-extended on read

The monitor registers below exist only when ``MON_EN`` = 1, and ``BUILD`` bit
1 then reads 1. With ``MON_EN`` = 0 every address from 0x700 to 0x7FF answers
PSLVERR, as an unmapped address does. Every monitor register read completes in
the first cycle of its access phase. The results are defined in :doc:`spec`,
Monitors.

.. list-table:: Monitors (``MON_EN`` = 1)
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Fields (reset)
   * - 0x700
     - ``MON_CMD``
     - CMD
     - write: 0 start, 1 stop (both: clear); read: 0 running, 1 done (0)
   * - 0x704
     - ``MON_WORDS``
     - RW
     - 31:0 mon_words, window length in valid words, 0 runs until a stop (65536)
   * - 0x708
     - ``MON_LANES``
     - RW
     - 15:0 mon_lane_mask (0xFFFF)
   * - 0x70C
     - ``MON_HIST``
     - RW
     - 3:0 hist_lane (0), 9:8 hist_shift (0)
   * - 0x710
     - ``MON_SLICER_OFF``
     - RW
     - 7:0 slicer_off[0] (0), 15:8 slicer_off[1] (0), 23:16 slicer_off[2] (0), each signed
   * - 0x714
     - ``MON_HIST_SEL``
     - RW
     - 6:0 bin ``32a + k`` (0); a read of ``MON_HIST_DATA`` adds 1 modulo 128
   * - 0x718
     - ``MON_HIST_DATA``
     - RO
     - 23:0 the bin that ``MON_HIST_SEL`` selected in the cycle before
   * - 0x720
     - ``MON_WORD_CNT``
     - RO
     - 31:0 words accumulated
   * - 0x724
     - ``MON_SYMBOLS_LO``
     - RO
     - 31:0 symbols accumulated, bits 31:0
   * - 0x728
     - ``MON_SYMBOLS_HI``
     - RO
     - 15:0 bits 47:32
   * - 0x72C
     - ``MON_NOISE_LO``
     - RO
     - 31:0 sum of ``e`` squared, bits 31:0
   * - 0x730
     - ``MON_NOISE_HI``
     - RO
     - 15:0 bits 47:32
   * - 0x734
     - ``MON_SIGNAL_LO``
     - RO
     - 31:0 sum of the squared levels, bits 31:0
   * - 0x738
     - ``MON_SIGNAL_HI``
     - RO
     - 15:0 bits 47:32
   * - 0x73C
     - ``MON_SNR``
     - RO
     - 15:0 SNR in 1/16 dB, sign-extended
   * - 0x740 + 4j
     - ``MON_SLICER_CNT[j]``, j = 0..2
     - RO
     - 31:0 second-slicer disagreements at threshold ``j``
   * - 0x760
     - ``MON_LIMIT_CNT``
     - CNT
     - 31:0 times the frequency integrator reached its limit
   * - 0x764
     - ``MON_DET_CNT``
     - CNT
     - 31:0 final decisions that differ from the DFE decision

The monitor configuration is reset by ``presetn``, and the window state, the
results, the histogram and the counters by ``rst_n``.

The register offsets for software are in ``include/jw_rxdsp_regs.h``.
