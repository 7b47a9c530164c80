/* =============================================================================
 * pnc_regs.h : Panacade-PMU register offsets and fields
 * =============================================================================
 */
#ifndef PNC_REGS_H
#define PNC_REGS_H

/* Offsets are byte offsets from the block base. Each field has a shift and an
 * unshifted mask; PNC_FIELD_GET/PNC_FIELD_SET use them. */
#define PNC_FIELD_GET(reg, name)      (((reg) >> name##_SHIFT) & name##_MASK)
#define PNC_FIELD_SET(reg, name, val) \
  (((reg) & ~(name##_MASK << name##_SHIFT)) | (((val) & name##_MASK) << name##_SHIFT))

/* =============================================================================
 * Domains, rails, PLLs, kinds
 * =============================================================================
 */
#define PNC_N_CORE                    16u
#define PNC_N_DOM                     27u
#define PNC_N_RAIL                    6u
#define PNC_N_PLL                     7u
#define PNC_N_PSTATE                  8u
#define PNC_N_SENSOR                  16u
#define PNC_N_RET                     20u  /* domains 0..19 have retention */

#define PNC_DOM_CORE(i)               (i)
#define PNC_DOM_L2(c)                 (16u + (c))
#define PNC_DOM_LLC                   20u
#define PNC_DOM_FABRIC                21u
#define PNC_DOM_GPU                   22u
#define PNC_DOM_GPU_S0                23u
#define PNC_DOM_GPU_S1                24u
#define PNC_DOM_NPU                   25u
#define PNC_DOM_IO                    26u
#define PNC_SRC_PACKAGE               27u
#define PNC_SRC_LIMITS                28u

#define PNC_KIND_CORE                 0u
#define PNC_KIND_L2                   1u
#define PNC_KIND_UNCORE               2u
#define PNC_KIND_DEVICE               3u

/* =============================================================================
 * Block
 * =============================================================================
 */
#define PNC_ID                        0x000u
#define PNC_ID_RESET                  0x504E0100u
#define PNC_ID_BLOCK_SHIFT            16
#define PNC_ID_BLOCK_MASK             0xFFFFu
#define PNC_ID_MAJOR_SHIFT            8
#define PNC_ID_MAJOR_MASK             0xFFu
#define PNC_ID_MINOR_SHIFT            0
#define PNC_ID_MINOR_MASK             0xFFu

#define PNC_IRQ_STATUS                0x004u  /* W1C */
#define PNC_IRQ_ENABLE                0x008u  /* RW  */
#define PNC_IRQ_LOG                   (1u << 0)
#define PNC_IRQ_LOG_OVF               (1u << 1)
#define PNC_IRQ_TIMEOUT               (1u << 2)
#define PNC_IRQ_TRIP                  (1u << 3)
#define PNC_IRQ_AON_RST               (1u << 4)
#define PNC_IRQ_HOT                   (1u << 5)
#define PNC_IRQ_PKG_WAKE              (1u << 6)
#define PNC_IRQ_PKG_SLEEP             (1u << 7)
#define PNC_IRQ_CAP_SAT               (1u << 8)
#define PNC_IRQ_STALE                 (1u << 9)
#define PNC_IRQ_UNCORR                (1u << 10)
#define PNC_IRQ_ALL                   0x7FFu

#define PNC_LOG_DATA                  0x010u  /* RO, a read removes the entry, one wait state */
#define PNC_LOG_DATA_VALID_SHIFT      31
#define PNC_LOG_DATA_VALID_MASK       0x1u
#define PNC_LOG_DATA_ARG_SHIFT        28  /* rail or PLL number, see the event codes */
#define PNC_LOG_DATA_ARG_MASK         0x7u
#define PNC_LOG_DATA_CODE_SHIFT       23
#define PNC_LOG_DATA_CODE_MASK        0x1Fu
#define PNC_LOG_DATA_SOURCE_SHIFT     18
#define PNC_LOG_DATA_SOURCE_MASK      0x1Fu
#define PNC_LOG_DATA_TIME_SHIFT       0
#define PNC_LOG_DATA_TIME_MASK        0x3FFFFu

#define PNC_LOG_STATUS                0x014u  /* RO */
#define PNC_LOG_STATUS_DROPS_SHIFT    8
#define PNC_LOG_STATUS_DROPS_MASK     0xFFu
#define PNC_LOG_STATUS_COUNT_SHIFT    0
#define PNC_LOG_STATUS_COUNT_MASK     0x3Fu

#define PNC_LOG_CTRL                  0x018u  /* W1P */
#define PNC_LOG_CTRL_CLEAR            (1u << 0)

#define PNC_LOG_DEPTH                 32u

/* Event codes */
#define PNC_EVT_GATED                 1u
#define PNC_EVT_RUNNING               2u
#define PNC_EVT_ABORT                 3u
#define PNC_EVT_TO_QUIESCE            4u
#define PNC_EVT_TO_FLUSH              5u
#define PNC_EVT_TO_SAVE               6u
#define PNC_EVT_TO_SWITCH             7u
#define PNC_EVT_TO_RESTORE            8u
#define PNC_EVT_TO_READY              9u
#define PNC_EVT_TO_RAIL               10u  /* ARG = rail */
#define PNC_EVT_TO_PLL                11u  /* ARG = PLL */
#define PNC_EVT_THERM_TRIP            12u
#define PNC_EVT_AON_RESET             13u
#define PNC_EVT_PKG_SLEEP             14u
#define PNC_EVT_PKG_WAKE              15u
#define PNC_EVT_THERM_LIMIT           16u  /* ARG = rail */
#define PNC_EVT_CAP_SAT               17u
#define PNC_EVT_SENSOR_STALE          18u
#define PNC_EVT_PKG_REFUSED           19u
#define PNC_EVT_FLUSH_ERR             20u
#define PNC_EVT_SENSOR_LOST           21u  /* ARG = rail */
#define PNC_EVT_TO_RETAIN             22u
#define PNC_EVT_TO_RRESTORE           23u
#define PNC_EVT_RET_LOST              24u

/* =============================================================================
 * Time base and wake timers
 * =============================================================================
 */
#define PNC_NOW                       0x040u  /* RO */
#define PNC_NOW_STATUS                0x044u  /* RO */
#define PNC_NOW_STATUS_VALID          (1u << 0)
#define PNC_TIMER_ARM                 0x048u  /* W1S, bit i = timer i */
#define PNC_TIMER_DISARM              0x04Cu  /* W1C, reads as TIMER_ARM */
#define PNC_TIMER_DL(i)               (0x080u + 4u * (i))  /* RW, i = 0..15 */

/* =============================================================================
 * Idle policy
 * =============================================================================
 */
#define PNC_MODE_NEVER                0u
#define PNC_MODE_ALWAYS               1u
#define PNC_MODE_FIXED                2u
#define PNC_MODE_STORM                3u
#define PNC_MODE_MAVG                 4u
#define PNC_MODE_TABLE                5u

#define PNC_POLICY_MODE               0x100u
#define PNC_POLICY_MODE_RESET         0x00002222u
#define PNC_POLICY_MODE_SHIFT(c)      (4 * (c))  /* cluster c, c = 0..3 */
#define PNC_POLICY_MODE_MASK          0x7u

#define PNC_POLICY_CTRL               0x104u
#define PNC_POLICY_CTRL_RESET         0x00202020u
#define PNC_POLICY_CTRL_FALLBACK_L2_SHIFT 16
#define PNC_POLICY_CTRL_FALLBACK_L2_MASK 0xFFu
#define PNC_POLICY_CTRL_FALLBACK_CORE_SHIFT 8
#define PNC_POLICY_CTRL_FALLBACK_CORE_MASK 0xFFu
#define PNC_POLICY_CTRL_CONF_THRESH_SHIFT 4
#define PNC_POLICY_CTRL_CONF_THRESH_MASK 0x3u
#define PNC_POLICY_CTRL_MA_LEN_SHIFT  0
#define PNC_POLICY_CTRL_MA_LEN_MASK   0x3u

#define PNC_POLICY_DELAY              0x108u
#define PNC_POLICY_DELAY_RESET        0x00800040u
#define PNC_POLICY_DELAY_UNCORE_SHIFT 16
#define PNC_POLICY_DELAY_UNCORE_MASK  0xFFFFu
#define PNC_POLICY_DELAY_FIXED_SHIFT  0
#define PNC_POLICY_DELAY_FIXED_MASK   0xFFFFu

#define PNC_STORM                     0x10Cu
#define PNC_STORM_RESET               0x00100400u
#define PNC_STORM_THRESH_SHIFT        16
#define PNC_STORM_THRESH_MASK         0xFFu
#define PNC_STORM_INTERVAL_SHIFT      0
#define PNC_STORM_INTERVAL_MASK       0xFFFFu

/* Bin edge e is in word e / 2 at bit 16 * (e % 2) */
#define PNC_BIN_EDGE(e)               (0x110u + 4u * ((e) / 2u))
#define PNC_BIN_EDGE_SHIFT(e)         (16 * ((e) % 2))
#define PNC_BIN_EDGE_MASK             0xFFFFu

/* =============================================================================
 * Break-even coefficients, set k = 0 core, 1 L2
 * =============================================================================
 */
#define PNC_BE_E_FIXED(k)             (0x140u + 0x10u * (k))
#define PNC_BE_E_FIXED_MASK           0xFFFFFFu
#define PNC_BE_ENERGY(k)              (0x144u + 0x10u * (k))
#define PNC_BE_ENERGY_RECIP_SHIFT     16
#define PNC_BE_ENERGY_RECIP_MASK      0xFFFFu
#define PNC_BE_ENERGY_E_LINE_SHIFT    0
#define PNC_BE_ENERGY_E_LINE_MASK     0xFFFFu
#define PNC_BE_FLUSH(k)               (0x148u + 0x10u * (k))
#define PNC_BE_FLUSH_C_LINE_SHIFT     16
#define PNC_BE_FLUSH_C_LINE_MASK      0xFFu
#define PNC_BE_FLUSH_K_TICK_SHIFT     0
#define PNC_BE_FLUSH_K_TICK_MASK      0xFFFFu
#define PNC_BE_RESTORE(k)             (0x14Cu + 0x10u * (k))
#define PNC_BE_RESTORE_MASK           0xFFFFu
#define PNC_BE_COMMIT                 0x160u  /* W1S, clears when applied */
#define PNC_BE_COMMIT_COMMIT          (1u << 0)

/* =============================================================================
 * Domains
 * =============================================================================
 */
#define PNC_DOM_ON                    0x180u  /* W1S, bit d = domain d */
#define PNC_DOM_ON_RESET              0x04000000u
#define PNC_DOM_OFF                   0x184u  /* W1C, reads as DOM_ON */
#define PNC_DOM_RETRY                 0x188u  /* W1P */
#define PNC_DOM_FAULT                 0x18Cu  /* RO */
#define PNC_DOM_STATE(d)              (0x1A0u + 4u * ((d) / 4u))  /* RO */
#define PNC_DOM_STATE_SHIFT(d)        (8 * ((d) % 4))
#define PNC_DOM_STATE_MASK            0x1Fu

#define PNC_SEQ_OFF                   0u
#define PNC_SEQ_X_SEG                 1u
#define PNC_SEQ_X_CLK                 2u
#define PNC_SEQ_X_RST                 3u
#define PNC_SEQ_X_RESTORE             4u
#define PNC_SEQ_X_ISO                 5u
#define PNC_SEQ_X_QUIESCE             6u
#define PNC_SEQ_RUN                   7u
#define PNC_SEQ_N_HOLD                8u
#define PNC_SEQ_N_QUIESCE             9u
#define PNC_SEQ_N_CLKGATE             10u
#define PNC_SEQ_N_WAIT                11u
#define PNC_SEQ_N_FLUSH               12u
#define PNC_SEQ_N_SAVE                13u
#define PNC_SEQ_N_ISO                 14u
#define PNC_SEQ_N_RST                 15u
#define PNC_SEQ_N_SWOFF               16u
#define PNC_SEQ_A_UNWIND              17u
#define PNC_SEQ_FAULT                 18u
#define PNC_SEQ_X_HOLD                19u
#define PNC_SEQ_N_RETAIN              20u
#define PNC_SEQ_RET                   21u
#define PNC_SEQ_X_RRESTORE            22u
#define PNC_SEQ_R_FAULT               23u
#define PNC_SEQ_R_LOST                24u

/* Timeouts in units of 16 control cycles, 0 disables */
#define PNC_TIMEOUT0                  0x1C0u  /* FLUSH 31:16, QUIESCE 15:0 */
#define PNC_TIMEOUT0_RESET            0x04000100u
#define PNC_TIMEOUT1                  0x1C4u  /* RESTORE 31:16, SAVE 15:0 */
#define PNC_TIMEOUT1_RESET            0x01000100u
#define PNC_TIMEOUT2                  0x1C8u  /* READY 31:16, SWITCH 15:0 */
#define PNC_TIMEOUT2_RESET            0x10000100u
#define PNC_TIMEOUT3                  0x1CCu  /* PLL 31:16, RAIL 15:0 */
#define PNC_TIMEOUT3_RESET            0x08001000u
#define PNC_TIMEOUT4                  0x1D8u  /* RRESTORE 31:16, RETAIN 15:0 */
#define PNC_TIMEOUT4_RESET            0x01000100u
#define PNC_TIMEOUT_HI_SHIFT          16
#define PNC_TIMEOUT_LO_SHIFT          0
#define PNC_TIMEOUT_MASK              0xFFFFu

#define PNC_RUSH_BUDGET               0x1D0u
#define PNC_RUSH_BUDGET_RESET         0x00000010u
#define PNC_RUSH_BUDGET_MASK          0xFFu
#define PNC_SEG_COST                  0x1D4u  /* byte k = kind k */
#define PNC_SEG_COST_RESET            0x08080804u
#define PNC_SEG_COST_SHIFT(k)         (8 * (k))
#define PNC_SEG_COST_MASK             0xFFu

#define PNC_PKG_CTRL                  0x1E0u
#define PNC_PKG_CTRL_EN               (1u << 0)
#define PNC_PKG_STATUS                0x1E4u  /* RO */
#define PNC_PKG_STATUS_ENTRIES_SHIFT  16
#define PNC_PKG_STATUS_ENTRIES_MASK   0xFFFFu
#define PNC_PKG_STATUS_STATE_SHIFT    0
#define PNC_PKG_STATUS_STATE_MASK     0xFu
#define PNC_PKG_RESIDENCY             0x1E8u  /* RO, ticks */

/* =============================================================================
 * L2
 * =============================================================================
 */
#define PNC_L2_DIRTY(c)               (0x200u + 4u * (c))  /* RO */
#define PNC_L2_DIRTY_MASK             0x1FFFFu

/* =============================================================================
 * Retention, kind 0 core, 1 L2
 * =============================================================================
 */
#define PNC_RET_CTRL                  0x300u
#define PNC_RET_CTRL_RESET            0x00002230u
#define PNC_RET_CTRL_PROMO_DIS(k)     (1u << (16 + (k)))
#define PNC_RET_CTRL_PROMO_SHIFT_SHIFT(k) (8 + 4 * (k))
#define PNC_RET_CTRL_PROMO_SHIFT_MASK 0xFu
#define PNC_RET_CTRL_DEPTH(k)         (1u << (4 + (k)))  /* 1 = OFF, 0 = R */
#define PNC_RET_CTRL_EN(k)            (1u << (k))

/* Shadow fields of the break-even sets, applied by BE_COMMIT */
#define PNC_RET_TBE                   0x304u
#define PNC_RET_TBE_RESET             0x00100004u
#define PNC_RET_TBE_SHIFT(k)          (16 * (k))
#define PNC_RET_TBE_MASK              0xFFFFu
#define PNC_RET_TX                    0x308u
#define PNC_RET_TX_RESET              0x00000040u
#define PNC_RET_TX_CORE_SHIFT         0
#define PNC_RET_TX_CORE_MASK          0xFFFFu
#define PNC_RET_X                     0x30Cu
#define PNC_RET_X_RESET               0x01000100u
#define PNC_RET_X_X_LINE_SHIFT        16  /* Q0.16 ticks per dirty line */
#define PNC_RET_X_X_LINE_MASK         0xFFFFu
#define PNC_RET_X_X_FIXED_SHIFT       0
#define PNC_RET_X_X_FIXED_MASK        0xFFFFu

#define PNC_RET_PROMO                 0x310u
#define PNC_RET_PROMO_RESET           0x04000200u
#define PNC_RET_PROMO_SHIFT(k)        (16 * (k))
#define PNC_RET_PROMO_MASK            0xFFFFu
#define PNC_RET_VID(r)                (0x314u + 4u * ((r) / 4u))  /* byte at PNC_RAIL_SHIFT(r) */
#define PNC_RET_VID0_RESET            0x30303030u
#define PNC_RET_VID1_RESET            0x00003030u
#define PNC_RET_LEAK                  0x31Cu
#define PNC_RET_LEAK_SHIFT(k)         (16 * (k))
#define PNC_RET_LEAK_MASK             0xFFFFu

#define PNC_RET_COUNT(x)              (0x340u + 4u * (x))  /* RO, x = 0..19 */
#define PNC_RET_COUNT_PROMOTIONS_SHIFT 16
#define PNC_RET_COUNT_PROMOTIONS_MASK 0xFFFFu
#define PNC_RET_COUNT_ENTRIES_SHIFT   0
#define PNC_RET_COUNT_ENTRIES_MASK    0xFFFFu

/* =============================================================================
 * Voltage and frequency scaling
 * =============================================================================
 */
#define PNC_PSTATE_REQ                0x400u  /* nibble p = PLL p */
#define PNC_PSTATE_REQ_RESET          0x04444444u
#define PNC_IDLE_PSTATE               0x404u  /* nibble p = {EN, PSTATE} */
#define PNC_PLL_NIBBLE_SHIFT(p)       (4 * (p))
#define PNC_PSTATE_MASK               0x7u
#define PNC_IDLE_PSTATE_EN            0x8u

#define PNC_RAIL_FLOOR(r)             (0x408u + 4u * ((r) / 4u))
#define PNC_RAIL_SLEEP(r)             (0x410u + 4u * ((r) / 4u))
#define PNC_RAIL_VID(r)               (0x420u + 4u * ((r) / 4u))  /* RO */
#define PNC_RAIL_SHIFT(r)             (8 * ((r) % 4))
#define PNC_RAIL_VID_MASK             0xFFu

#define PNC_DVFS_CTRL                 0x418u
#define PNC_DVFS_CTRL_RESET           0x00000140u
#define PNC_DVFS_CTRL_LLC_FOLLOW      (1u << 8)
#define PNC_DVFS_CTRL_IO_VID_SHIFT    0
#define PNC_DVFS_CTRL_IO_VID_MASK     0xFFu

#define PNC_PLL_FREQ(p)               (0x430u + 4u * ((p) / 2u))  /* RO */
#define PNC_PLL_CEIL(p)               (0x440u + 4u * ((p) / 2u))  /* RO */
#define PNC_PLL_SHIFT(p)              (16 * ((p) % 2))
#define PNC_PLL_FREQ_MASK             0xFFFu

#define PNC_PSTATE(p, e)              (0x500u + 0x20u * (p) + 4u * (e))
#define PNC_PSTATE_VID_SHIFT          16
#define PNC_PSTATE_VID_MASK           0xFFu
#define PNC_PSTATE_FREQ_SHIFT         0
#define PNC_PSTATE_FREQ_MASK          0xFFFu

/* =============================================================================
 * Power estimation
 * =============================================================================
 */
#define PNC_EST_CTRL                  0x600u
#define PNC_EST_CTRL_RESET            0x00000006u
#define PNC_EST_CTRL_WINDOW_MASK      0xFu
#define PNC_EST_CTRL_CLEAR            (1u << 8)  /* W1P */
#define PNC_PKG_POWER                 0x604u  /* RO */
#define PNC_PKG_ENERGY_LO             0x608u  /* RO, read first */
#define PNC_PKG_ENERGY_HI             0x60Cu  /* RO, half captured by the LO read */
#define PNC_ENERGY_SEL                0x610u
#define PNC_ENERGY_SEL_VALID          (1u << 31)  /* RO */
#define PNC_ENERGY_SEL_DOM_SHIFT      0
#define PNC_ENERGY_SEL_DOM_MASK       0x1Fu
#define PNC_DOM_ENERGY_LO             0x614u  /* RO */
#define PNC_DOM_ENERGY_HI             0x618u  /* RO */
#define PNC_ACT_WEIGHT(k, a)          (0x620u + 8u * (k) + 4u * ((a) / 2u))
#define PNC_ACT_WEIGHT_SHIFT(a)       (16 * ((a) % 2))
#define PNC_ACT_WEIGHT_MASK           0xFFFu

/* =============================================================================
 * Capping, thermal and current
 * =============================================================================
 */
#define PNC_CAP_CTRL                  0x700u
#define PNC_CAP_CTRL_RESET            0x00000F00u
#define PNC_CAP_CTRL_PLL_MASK_SHIFT   8
#define PNC_CAP_CTRL_PLL_MASK_MASK    0x7Fu
#define PNC_CAP_CTRL_EN               (1u << 0)
#define PNC_CAP_LIMIT                 0x704u
#define PNC_CAP_LIMIT_MASK            0xFFFFu
#define PNC_CAP_PI                    0x708u  /* KI 27:16, KP 11:0 */
#define PNC_CAP_PI_RESET              0x00100040u
#define PNC_CAP_STEP                  0x70Cu  /* MIN_STEP 27:16, BAND 7:0 */
#define PNC_CAP_STEP_RESET            0x00100004u

#define PNC_THERM_LEVEL               0x720u  /* CRIT 25:16, HOT 9:0 */
#define PNC_THERM_LEVEL_RESET         0x01A40168u
#define PNC_THERM_CTRL                0x724u  /* INTERVAL 31:16, FAILSAFE 14:12, HYST 9:0 */
#define PNC_THERM_CTRL_RESET          0x04000014u
#define PNC_THERM_CTRL_FAILSAFE_SHIFT 12
#define PNC_THERM_CTRL_FAILSAFE_MASK  0x7u
#define PNC_TEMP_MASK                 0x3FFu
#define PNC_SENSOR_MAP(s)             (0x728u + 4u * ((s) / 8u))
#define PNC_SENSOR_MAP_SHIFT(s)       (4 * ((s) % 8))
#define PNC_SENSOR_MAP_MASK           0x7u
#define PNC_SENSOR_MAP0_RESET         0x22111000u
#define PNC_SENSOR_MAP1_RESET         0x55443332u
#define PNC_THERM_STATUS              0x730u  /* RO */
#define PNC_THERM_STATUS_TRIP         (1u << 0)
#define PNC_THERM_STATUS_LOST_SHIFT   8   /* rail r has no usable sensor */
#define PNC_THERM_STATUS_LOST_MASK    0x3Fu
#define PNC_RAIL_TEMP(r)              (0x734u + 4u * ((r) / 2u))  /* RO */
#define PNC_RAIL_TEMP_SHIFT(r)        (16 * ((r) % 2))

#define PNC_CUR_WEIGHT                0x740u  /* byte a = class a */
#define PNC_CUR_WEIGHT_RESET          0x08040201u
#define PNC_CUR_WEIGHT_SHIFT(a)       (8 * (a))
#define PNC_CUR_WEIGHT_MASK           0x3Fu
#define PNC_CUR_LIMIT(c)              (0x744u + 4u * ((c) / 2u))
#define PNC_CUR_LIMIT_SHIFT(c)        (16 * ((c) % 2))
#define PNC_CUR_LIMIT_MASK            0xFFFu
#define PNC_CUR_HYST                  0x74Cu
#define PNC_CUR_HYST_MASK             0xFFFu

#define PNC_CAP_STATUS                0x750u  /* RO */
#define PNC_CAP_STATUS_RESET          0x0000FFFFu
#define PNC_CAP_STATUS_HOLD           (1u << 17)
#define PNC_CAP_STATUS_SAT            (1u << 16)
#define PNC_CAP_STATUS_FRAC_SHIFT     0
#define PNC_CAP_STATUS_FRAC_MASK      0xFFFFu
#define PNC_THERM_PSTATE              0x754u  /* RO, nibble r = rail r */
#define PNC_THERM_PSTATE_RESET        0x00777777u
#define PNC_THERM_PSTATE_SHIFT(r)     (4 * (r))
#define PNC_THERM_PSTATE_MASK         0x7u
#define PNC_SENSOR_CTRL               0x758u
#define PNC_SENSOR_CTRL_RESET         0x00000100u
#define PNC_SENSOR_CTRL_STALE_MASK    0xFFFFu
#define PNC_SENSOR_STATUS             0x75Cu  /* RO, bit s = sensor s */
#define PNC_SENSOR_STATUS_STALE_MASK  0xFFFFu
#define PNC_CUR_STATUS                0x760u  /* RO, bit c = cluster c */
#define PNC_CUR_STATUS_THROTTLE_MASK  0xFu

/* =============================================================================
 * Leakage table: kind k, VID bucket v, temperature bucket t
 * =============================================================================
 */
#define PNC_LEAK(k, v, t)             (0xC00u + 4u * (64u * (k) + 8u * (v) + (t)))
#define PNC_LEAK_MASK                 0xFFFFu

#endif /* PNC_REGS_H */
