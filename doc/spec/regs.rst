Register file (pnc_regs)
========================

``pnc_regs`` is the APB4 slave of the block. It holds every register of the
map in the interface specification, drives the configuration of all units
straight from those registers, and contains the event log and the interrupt
controller. It also holds the leakage table RAM, which firmware writes through
the register window and the power estimation unit reads through a read port
of its own. The register map is held in the package ``pnc_regs_pkg``, and
the unit is split into the modules below.

=================== ==========================================================
Module              Contents
=================== ==========================================================
``pnc_regs``        Request register, acceptance, APB response, leakage table
                    RAM, PKG_ENERGY_HI snapshot, PKG_STATUS.ENTRIES, RET_COUNT
                    counters, interrupts
``pnc_regs_rd``     Read decode of every register and status word
``pnc_regs_cfg``    Configuration registers, their reset values, writes and
                    hardware updates
``pnc_regs_log``    Event log storage and arbitration
=================== ==========================================================


Ports
-----

The unit has the following ports. All are synchronous to ``i_clk``.

=============== ===== ================ ================================================
Port            Dir   Width            Meaning
=============== ===== ================ ================================================
i_rst_n         in    1                Synchronized control reset, active low
i_psel ...      in    APB4             PSEL, PENABLE, PWRITE, PADDR, PWDATA, PSTRB, PPROT
o_prdata ...    out   APB4             PRDATA, PREADY, PSLVERR
i_init_done     in    1                RAM clearing of the other units has ended
i_apb_hold      in    1                No new transfer is accepted while high
i_leak_rd_en    in    1                Estimation read of the leakage table
i_leak_rd_addr  in    8                Entry read, 64k + 8v + t
o_leak_rd_data  out   16               Entry read, valid in the cycle after i_leak_rd_en
o_cfg           out   ``cfg_t``        Configuration registers
i_sts           in    ``sts_t``        Status of the units, read through the map
i_hw            in    ``hw_upd_t``     Hardware updates of register bits
i_now           in    32               Time base, ticks
i_evt_valid     in    29               Source s holds an event
i_evt_code      in    29 x 5           Event code of source s
i_evt_arg       in    29 x 3           Event argument (rail or PLL) of source s
o_evt_ack       out   29               Event of source s taken, one-cycle pulse
i_irq_set       in    11               Sets IRQ_STATUS bit n in every cycle it is high
o_irq           out   1                Interrupt to the management core
i_ret_entry     in    20               Context x reached RET, one-cycle pulse
i_promo_start   in    20               Context x started a promotion, one-cycle pulse
=============== ===== ================ ================================================

Event sources 0 to 26 are the domain sequencers. Source 27 is the package
source, which carries the rail and PLL timeouts of ``pnc_dvfs``, the
AON_RESET event and the package sleep events. Source 28 is the limits source
of the capping unit. A DVFS timeout waits while a package event is pending
and is logged after it, so both are kept.

``i_apb_hold`` is driven by the package sleep sequence and
``i_leak_rd_en``, ``i_leak_rd_addr`` by the power estimation unit. In a
build without those units ``pnc_top`` ties them low.

Transfer timing
---------------

The address, PWRITE, PPROT[0] and PSTRB are registered at the end of every
cycle, together with a request flag that is set when PSEL is high and
PREADY is low. In the access phase the request register therefore holds the
values of the setup phase, and every decode, register write and RAM access
starts from it. PWDATA is taken from the pins in the accept cycle, where it
only passes the byte-lane mask.

A transfer is accepted in the first cycle in which the request flag is set,
the slave is ready and no RAM read of an earlier transfer is still waiting
for its response. In normal operation this is the access phase, the cycle
after the setup phase. The slave is ready once its own RAM clearing has
ended, ``i_init_done`` is high and ``i_rst_n`` is high. The master must hold
the address, PWRITE, PWDATA, PSTRB and PPROT from the setup phase through the
access phase as APB4 requires. No transfer is accepted in a cycle in which
``i_init_done`` is low or ``i_apb_hold`` is high, whenever that is, while a
RAM read accepted earlier completes. A transfer to the leakage table window
(0xC00 to 0xFFC) is also not accepted in a cycle in which ``i_leak_rd_en``
is high. The table below gives the cycle of each effect, where t is the
accept cycle.

========================================================= ============
Effect                                                    Cycle
========================================================= ============
Register written, PSLVERR decided, log entry removed      end of t
New register value on ``o_cfg``                           t + 1
DOM_RETRY pulse on ``o_cfg.retry``                        t + 1 only
PREADY high for a register access or an error response    t
PREADY high for a read of LOG_DATA or of the leakage RAM  t + 1
========================================================= ============

PREADY, PSLVERR and PRDATA are decoded from flops in the cycle of the
response, and no input pin reaches them through logic. PREADY is high for
exactly one cycle per transfer, and PSLVERR and PRDATA are 0 in every other
cycle. Because acceptance is a single-cycle decision, a transfer posted
while acceptance is blocked simply waits. It is accepted in the first cycle
in which every condition above holds and then follows the table from that
cycle. A register read returns the value the register held in cycle t,
before any update at the end of that cycle. PRDATA is 0 with PSLVERR and on
writes. A setup phase in the cycle after a transfer completes is followed by
its access phase, in which it is accepted at once, so n back-to-back register
transfers take 2n cycles and each RAM read adds one.

An error response is decided in the accept cycle and has no wait state, also
in the two RAM windows. A transfer with an error changes no register, removes
no log entry and writes no RAM.

Hold
~~~~

The package sleep sequence raises ``i_apb_hold`` before it stops the control
clock and lowers it once the clock runs again. Let h be the first cycle with
the hold high. A transfer accepted in cycle h - 1 still completes, with PREADY
in cycle h - 1 for a register access or an error and in cycle h for a
LOG_DATA or leakage table read. No transfer is accepted from cycle h on, so
PREADY is low from cycle h + 1 until the first accept that follows the fall
of the hold. A transfer posted while the hold is high is accepted in the
first cycle with the hold low, and a write held this way changes nothing
until then. The package sleep sequence must therefore keep the clock running
for at least one cycle after it raises the hold.

Reset
-----

A control reset alone resets every register to the reset value in the
interface specification, empties the event log, clears DROPS, IRQ_STATUS and
IRQ_ENABLE, clears the PKG_ENERGY_HI snapshot and PKG_STATUS.ENTRIES, and
drops ``o_irq``, PREADY, PSLVERR and PRDATA to 0. Other status registers
follow their units.

Cycle 0 is the first cycle with ``i_rst_n`` high. In cycles 0 to 255 the unit
writes 0 into the 256 leakage table entries and accepts no transfer. An
estimation read in these cycles returns 0. The request flag is clear in
cycle 0. A transfer is accepted from cycle 256 on, in the first cycle in
which ``i_init_done`` is also high. A register read whose setup phase is in
cycle 0 therefore completes in cycle 256 with 255 wait states when
``i_init_done`` is already high.

No transfer is accepted and no response is given in a cycle with ``i_rst_n``
low, so PREADY, PSLVERR and PRDATA are 0 from the first cycle of a reset. A
transfer in progress when the reset asserts loses its response, or the RAM
read it waits for, and is never partly carried out. The master keeps the
access phase with PREADY low, and the slave accepts the transfer again once
it is ready after the reset, so it is carried out on the reset state (a
LOG_DATA read then returns 0).

Event log
---------

The log is a FIFO of 32 entries kept in a one-read, one-write register file
(``pnc_rf_1r1w``). Each entry holds the event argument, the event code, the
source and bits 17:0 of ``i_now`` in the cycle the log takes the event, and
reads back through LOG_DATA in the layout of the interface specification.

Arbitration
~~~~~~~~~~~

Every source holds one event at most and keeps ``i_evt_valid`` high until the
event is acknowledged. In each cycle in which any source is valid the log takes
exactly one event and pulses ``o_evt_ack`` of that source in the same cycle.
The source taken is the first valid source after the one taken last, in
increasing source order and wrapping from 28 to 0. After reset the search
starts at source 0. A source can present its next event in the cycle after its
acknowledge, and with all 29 sources valid each one is taken once every 29
cycles.

Full log and reads
~~~~~~~~~~~~~~~~~~

An event taken while the log holds 32 entries at the start of the cycle is
dropped. It is still acknowledged, DROPS counts it up to 255 and IRQ_LOG_OVF is
set. A read that removes an entry in the same cycle does not make room for it.
Otherwise the event is stored behind the newest entry, also when a read
removes the oldest entry in the same cycle, in which case COUNT is unchanged.

A LOG_DATA read removes the oldest entry at the end of its accept cycle and
returns it one wait state later with VALID set. A read of an empty log removes
nothing and returns 0, even if an event is stored in its accept cycle.

A write of 1 to LOG_CTRL.CLEAR empties the log and clears DROPS at the end of
its accept cycle. An event taken in the same cycle is stored after the clear
and is the only entry left.

Interrupt causes
~~~~~~~~~~~~~~~~

The log sets three interrupt status bits at the end of the cycle in which it
takes an event:

* IRQ_LOG when the event is stored in an empty log (COUNT = 0 at the start of
  the cycle, or a clear in the same cycle);
* IRQ_LOG_OVF when the event is dropped;
* IRQ_TIMEOUT when the event code is 4 to 11, 22 or 23 (a timeout) or 20
  (FLUSH_ERR), stored or dropped;
* IRQ_STALE when the event code is 21 (SENSOR_LOST), stored or dropped;
* IRQ_UNCORR when the event code is 24 (RET_LOST), stored or dropped.

IRQ_STALE and IRQ_UNCORR are also set through ``i_irq_set``, and the other
six bits are set only through it. ``pnc_top`` drives ``i_irq_set[10]`` low.

Firmware that clears IRQ_LOG first and then reads LOG_DATA until VALID is 0
sees every event, because an event taken after the last read finds the log
empty and sets IRQ_LOG again.

Interrupts
----------

IRQ_STATUS bit n is set at the end of every cycle in which one of its causes is
present, which includes ``i_irq_set[n]``. A W1C write clears the written bits
at the end of its accept cycle, and a cause present in the same cycle keeps
its bit set. ``o_irq`` is a flop that is loaded with 1 when some bit is set
in both IRQ_STATUS and IRQ_ENABLE, so a cause in cycle t raises ``o_irq`` in
cycle t + 2, and a write to IRQ_STATUS or IRQ_ENABLE accepted in cycle t
changes ``o_irq`` in cycle t + 2.

Hardware updates
----------------

The hardware updates below act at the end of the cycle in which their input is
high. Their outcome against a write of the same bit in the same cycle is given
in the interface specification.

===================== ========================================================
Input                 Update
===================== ========================================================
timer_fired[i]        Clears TIMER_ARM bit i (a TIMER_ARM write of bit i in the
                      same cycle sets it again one cycle later)
be_committed          Clears BE_COMMIT.COMMIT
dev_wake[k]           Sets DOM_ON bit 22 + k, in every cycle the input is high
===================== ========================================================

Status and estimation registers
-------------------------------

Most status registers are plain views of ``i_sts`` in the accept cycle. The
exceptions are listed below.

===================== ========================================================
Register              Behaviour
===================== ========================================================
PKG_ENERGY_LO         A read also loads bits 63:32 of ``i_sts.pkg_energy`` of
                      its accept cycle into a 32-bit snapshot register
PKG_ENERGY_HI         Returns the snapshot register, 0 after reset until the
                      first PKG_ENERGY_LO read
PKG_STATUS.ENTRIES    16-bit counter, incremented at the end of each cycle in
                      which ``i_irq_set[7]`` (PKG_SLEEP) is high after a cycle
                      in which it was low, wraps, reset to 0
RET_COUNT[x].ENTRIES  16-bit counter, incremented at the end of each cycle in
                      which ``i_ret_entry[x]`` is high, wraps, reset to 0
RET_COUNT[x].         16-bit counter, incremented at the end of each cycle in
PROMOTIONS            which ``i_promo_start[x]`` is high, wraps, reset to 0
EST_CTRL.CLEAR        A write with bit 8 set gives ``o_cfg.energy_clear`` high
                      in cycle t + 1 only
ENERGY_SEL            A write with PSTRB[0] set loads DOM and gives
                      ``o_cfg.energy_sel_wr`` high in cycle t + 1 only. VALID
                      is ``i_sts.energy_snap_valid`` and ignores writes
===================== ========================================================

A failed read of PKG_ENERGY_LO (PSLVERR) loads no snapshot. A RET_COUNT
read returns the count before any pulse of its accept cycle. The 40
counters are plain incrementers on flops, one per field, because pulses of
several contexts can come in one cycle.

Retention coefficients
----------------------

RET_TBE, RET_TX and RET_X hold no flops of their own. Their fields are the
``t_be_ret``, ``x_fixed`` and ``x_line`` fields of the break-even shadow
sets in ``o_cfg.be_shadow``: RET_TBE.CORE and RET_TX.CORE in set 0, RET_TBE.L2
and RET_X in set 1. The ``x_line`` field of set 0 is 0 after reset and no
write changes it. A write of the break-even words at 0x140 to 0x15C leaves
these fields alone, and a write of the retention words leaves the other
fields alone. BE_COMMIT copies them to the active sets with the rest.

Leakage table RAM
-----------------

The table is held in two single-port RAMs of 256 x 8 bits (``pnc_ram_sp``),
one for each byte lane of the 16-bit entry, so a write enables only the lanes
whose PSTRB bit is set and needs no read-modify-write. The entry index is the
word offset from 0xC00. An APB read is issued in the accept cycle, and the RAM output is returned on
PRDATA in the following cycle, which is the wait state.

The RAM port has three users, in this order of priority: the post-reset
clearing, the estimation read port and the APB. An estimation read with
``i_leak_rd_en`` high in cycle c reads entry ``i_leak_rd_addr`` and returns it
on ``o_leak_rd_data`` in cycle c + 1. In every other cycle
``o_leak_rd_data`` is 0. Because an APB access of the window is not accepted
in a cycle with an estimation read, each estimation read that meets it adds
one wait state. A write is applied after the estimation reads it met, so an
estimation read of the same entry in those cycles returns the old value. The
estimation unit must leave a cycle free now and then, or the APB access waits
until it does.

Assertions
----------

The unit checks the properties below when simulated with assertions on.

* PREADY is a one-cycle pulse and is high only in an access phase.
* PREADY is low while RAM clearing runs and when ``i_init_done`` is low in
  its own cycle and in the cycle before.
* PSLVERR is high only with PREADY, and a RAM read has exactly one wait state
  after it is accepted. A leakage table write completes in its accept cycle.
* No transfer is accepted while ``i_apb_hold`` is high, and PREADY is low in
  a held cycle with no RAM read in flight.
* An estimation read owns the RAM port: it writes nothing, reads the entry it
  names, and no APB access of the window is accepted or issued beside it.
* ``o_irq`` is high exactly when some bit was set in both IRQ_STATUS and
  IRQ_ENABLE in the previous cycle, and the DOM_RETRY pulse lasts one cycle.
* The log count never exceeds 32 and equals the distance between the write and
  read pointers, so the log can neither overflow nor underflow.
* The acknowledge is one-hot, goes only to a valid source and is given in
  every cycle with a valid source.
* No read and write of the log storage meet on one entry.
