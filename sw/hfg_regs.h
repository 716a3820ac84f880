/* Highlander-FHGW register map */
#ifndef HFG_REGS_H
#define HFG_REGS_H

/* Byte addresses on the 32-bit APB port. Every register is one 32-bit word. */

/* Global registers */
#define HFG_ID                      0x0000u
#define HFG_VERSION                 0x0004u
#define HFG_BUILD                   0x0008u
#define HFG_BUILD_CELLS             0x000Cu
#define HFG_SCRATCH                 0x0010u
#define HFG_ERROR_STATUS            0x0020u
#define HFG_ERROR_ENABLE            0x0024u
#define HFG_CT_LATENCY              0x0040u
#define HFG_SF_LATENCY              0x0044u
#define HFG_MIN_LATENCY             0x0048u
#define HFG_PTP_MARGIN              0x004Cu
#define HFG_GUARD_BAND              0x0050u
#define HFG_PROTECTED_RESERVE       0x0054u
#define HFG_CLASS_TABLE             0x0058u

/* Time base */
#define HFG_TIME_INCR_FRAC          0x0100u
#define HFG_TIME_INCR_NS            0x0104u
#define HFG_TIME_FREQ               0x0108u
#define HFG_TIME_STATUS             0x010Cu
#define HFG_TIME_INCR_EFF_LO        0x0110u
#define HFG_TIME_INCR_EFF_HI        0x0114u
#define HFG_TIME_COMMAND            0x0118u
#define HFG_TOD_LOAD_FRAC           0x0120u
#define HFG_TOD_LOAD_NS             0x0124u
#define HFG_TOD_LOAD_SEC_LO         0x0128u
#define HFG_TOD_LOAD_SEC_HI         0x012Cu
#define HFG_TOD_STEP_FRAC           0x0130u
#define HFG_TOD_STEP_NS             0x0134u
#define HFG_SNAP_TOD_FRAC           0x0140u
#define HFG_SNAP_TOD_NS             0x0144u
#define HFG_SNAP_TOD_SEC_LO         0x0148u
#define HFG_SNAP_TOD_SEC_HI         0x014Cu
#define HFG_SNAP_LT_FRAC            0x0150u
#define HFG_SNAP_LT_NS_LO           0x0154u
#define HFG_SNAP_LT_NS_HI           0x0158u
#define HFG_CONV_TOD_FRAC           0x0160u
#define HFG_CONV_TOD_NS             0x0164u
#define HFG_CONV_TOD_SEC_LO         0x0168u
#define HFG_CONV_TOD_SEC_HI         0x016Cu
#define HFG_CONV_LT_FRAC            0x0170u
#define HFG_CONV_LT_NS_LO           0x0174u
#define HFG_CONV_LT_NS_HI           0x0178u

/* Per-port configuration, port p from 0 to the build's port count less one */
#define HFG_PORT_BASE               0x0200u
#define HFG_PORT_STRIDE             0x0020u
#define HFG_PORT_CTRL(p)            (HFG_PORT_BASE + (p) * HFG_PORT_STRIDE + 0x00u)
#define HFG_PORT_BYTE_TIME_LO(p)    (HFG_PORT_BASE + (p) * HFG_PORT_STRIDE + 0x04u)
#define HFG_PORT_BYTE_TIME_HI(p)    (HFG_PORT_BASE + (p) * HFG_PORT_STRIDE + 0x08u)
#define HFG_PORT_INGRESS_LATENCY(p) (HFG_PORT_BASE + (p) * HFG_PORT_STRIDE + 0x0Cu)
#define HFG_PORT_EGRESS_LATENCY(p)  (HFG_PORT_BASE + (p) * HFG_PORT_STRIDE + 0x10u)
#define HFG_PORT_SCALED_LO(p)       (HFG_PORT_BASE + (p) * HFG_PORT_STRIDE + 0x14u)
#define HFG_PORT_SCALED_HI(p)       (HFG_PORT_BASE + (p) * HFG_PORT_STRIDE + 0x18u)

/* Flow table staging */
#define HFG_FLOW_INDEX              0x0400u
#define HFG_FLOW_DA_LO              0x0404u
#define HFG_FLOW_DA_HI              0x0408u
#define HFG_FLOW_MATCH              0x040Cu
#define HFG_FLOW_PORTS              0x0410u
#define HFG_FLOW_ACTION             0x0414u
#define HFG_FLOW_COMMIT             0x0418u

/* Global statistics */
#define HFG_FREE_CELLS              0x0800u
#define HFG_FREE_CELLS_LOW          0x0804u
#define HFG_STATS_COMMAND           0x0808u

/* Global PON counters: read LO first, which latches HI */
#define HFG_PON_LATE_LO             0x0810u
#define HFG_PON_LATE_HI             0x0814u
#define HFG_PON_SKIP_LO             0x0818u
#define HFG_PON_SKIP_HI             0x081Cu

/* Per-port counters: read LO first, which latches HI */
#define HFG_COUNTER_BASE            0x1000u
#define HFG_COUNTER_PORT_STRIDE     0x0100u
#define HFG_COUNTER_STRIDE          0x0008u
#define HFG_COUNTER_LO(p, c)        (HFG_COUNTER_BASE + (p) * HFG_COUNTER_PORT_STRIDE + (c) * HFG_COUNTER_STRIDE)
#define HFG_COUNTER_HI(p, c)        (HFG_COUNTER_LO(p, c) + 0x04u)

/* Counter index c */
#define HFG_COUNTER_RX_FRAMES        0u
#define HFG_COUNTER_RX_BYTES         1u
#define HFG_COUNTER_FCS_ERRORS       2u
#define HFG_COUNTER_LOOKUP_MISS      3u
#define HFG_COUNTER_FLOW_DROP        4u
#define HFG_COUNTER_NO_CELL_DROP     5u
#define HFG_COUNTER_OVERFLOW_DROP    6u
#define HFG_COUNTER_TAP_FAULT        7u
#define HFG_COUNTER_CUT_THROUGH      8u
#define HFG_COUNTER_STORE_FORWARD    9u
#define HFG_COUNTER_FCS_DROP         10u
#define HFG_COUNTER_RUNT_DROP        11u
#define HFG_COUNTER_OVERSIZE_DROP    12u
#define HFG_COUNTER_RESERVE_DROP     13u
#define HFG_COUNTER_DISABLED_DROP    14u
#define HFG_COUNTER_CT_BAD_TAIL_DROP 15u
#define HFG_COUNTER_QUEUE_FULL_DROP  16u
#define HFG_COUNTER_NO_GAP_DROP      17u
#define HFG_COUNTER_COMMIT_REFUSED   18u
#define HFG_COUNTER_TX_FRAMES        19u
#define HFG_COUNTER_TX_BYTES         20u
#define HFG_COUNTER_STOMP            21u
#define HFG_COUNTER_LATE_LAUNCH      22u
#define HFG_COUNTER_LATE_DROP        23u
#define HFG_COUNTER_ADMIT_DROP       24u
#define HFG_NUM_COUNTERS             25u

/* Window table staging, entry write and commit */
#define HFG_WINDOW_PORT             0x4000u
#define HFG_WINDOW_INDEX            0x4004u
#define HFG_WINDOW_START            0x4008u
#define HFG_WINDOW_STOP             0x400Cu
#define HFG_WINDOW_WRITE            0x4010u
#define HFG_WINDOW_STATUS           0x4014u
#define HFG_WINDOW_CYCLE_TIME       0x4020u
#define HFG_WINDOW_COUNT            0x4024u
#define HFG_WINDOW_BASE_FRAC        0x4028u
#define HFG_WINDOW_BASE_NS          0x402Cu
#define HFG_WINDOW_BASE_SEC_LO      0x4030u
#define HFG_WINDOW_BASE_SEC_HI      0x4034u
#define HFG_WINDOW_COMMIT           0x4038u

/* PON pattern staging and commit */
#define HFG_PON_LEAD                0x8000u
#define HFG_PON_STATUS              0x8004u
#define HFG_PON_INDEX               0x8008u
#define HFG_PON_CTRL                0x800Cu
#define HFG_PON_PERIOD_FRAC         0x8010u
#define HFG_PON_PERIOD_NS           0x8014u
#define HFG_PON_OFFSET              0x8018u
#define HFG_PON_BYTES               0x801Cu
#define HFG_PON_BASE_FRAC           0x8020u
#define HFG_PON_BASE_NS             0x8024u
#define HFG_PON_BASE_SEC_LO         0x8028u
#define HFG_PON_BASE_SEC_HI         0x802Cu
#define HFG_PON_COMMIT              0x8030u

/* Register values and fields */
#define HFG_ID_VALUE                       0x48464757u
#define HFG_VERSION_VALUE                  0x00010000u
#define HFG_BUILD_PORTS_SHIFT              0u
#define HFG_BUILD_PORTS_MASK               0x000000FFu
#define HFG_BUILD_WINDOWS_SHIFT            8u
#define HFG_BUILD_WINDOWS_MASK             0x0000FF00u
#define HFG_BUILD_FLOWS_SHIFT              16u
#define HFG_BUILD_FLOWS_MASK               0xFFFF0000u
#define HFG_BUILD_CELLS_CELLS_SHIFT        0u
#define HFG_BUILD_CELLS_CELLS_MASK         0x0000FFFFu
#define HFG_BUILD_CELLS_PATTERNS_SHIFT     16u
#define HFG_BUILD_CELLS_PATTERNS_MASK      0x00FF0000u

#define HFG_ERROR_LATE_LAUNCH              (1u << 0)
#define HFG_ERROR_COMMIT_REFUSED           (1u << 1)
#define HFG_ERROR_TAP_FAULT                (1u << 2)
#define HFG_ERROR_NO_CELL                  (1u << 3)
#define HFG_ERROR_APB                      (1u << 4)
#define HFG_ERROR_CONVERT_RANGE            (1u << 5)
#define HFG_ERROR_PON_COMMIT_REFUSED       (1u << 6)

#define HFG_CLASS_TABLE_PROTECT(c)         (1u << (c))
#define HFG_CLASS_TABLE_CUT_THROUGH(c)     (1u << (8u + (c)))

#define HFG_TIME_STATUS_UPDATE_BUSY        (1u << 0)
#define HFG_TIME_STATUS_CONVERT_BUSY       (1u << 1)
#define HFG_TIME_STATUS_CONVERT_DONE       (1u << 2)
#define HFG_TIME_STATUS_CONVERT_ERROR      (1u << 3)

#define HFG_TIME_COMMAND_LOAD              (1u << 0)
#define HFG_TIME_COMMAND_STEP              (1u << 1)
#define HFG_TIME_COMMAND_SNAPSHOT          (1u << 2)
#define HFG_TIME_COMMAND_CONVERT           (1u << 3)

#define HFG_PORT_CTRL_ENABLE               (1u << 0)
#define HFG_PORT_CTRL_OVERHEAD_SHIFT       8u
#define HFG_PORT_CTRL_OVERHEAD_MASK        0x00003F00u

#define HFG_FLOW_MATCH_VID_SHIFT           0u
#define HFG_FLOW_MATCH_VID_MASK            0x00000FFFu
#define HFG_FLOW_MATCH_ETHERTYPE_SHIFT     16u
#define HFG_FLOW_MATCH_ETHERTYPE_MASK      0xFFFF0000u
#define HFG_FLOW_PORTS_INGRESS_SHIFT       0u
#define HFG_FLOW_PORTS_INGRESS_MASK        0x0000000Fu
#define HFG_FLOW_PORTS_EGRESS_SHIFT        8u
#define HFG_FLOW_PORTS_EGRESS_MASK         0x00000F00u
#define HFG_FLOW_ACTION_VALID              (1u << 0)
#define HFG_FLOW_ACTION_MODE_SHIFT         4u
#define HFG_FLOW_ACTION_MODE_MASK          0x00000030u
#define HFG_FLOW_ACTION_CLASS_SHIFT        8u
#define HFG_FLOW_ACTION_CLASS_MASK         0x00000700u
#define HFG_FLOW_ACTION_MAX_LEN_SHIFT      16u
#define HFG_FLOW_ACTION_MAX_LEN_MASK       0x3FFF0000u
#define HFG_FLOW_MODE_CUT_THROUGH          0u
#define HFG_FLOW_MODE_STORE                1u
#define HFG_FLOW_MODE_DROP                 2u
#define HFG_FLOW_COMMIT_WRITE              (1u << 0)

#define HFG_STATS_COMMAND_RESET_WATERMARK  (1u << 0)

#define HFG_WINDOW_NS_MASK                 0x01FFFFFFu
#define HFG_WINDOW_WRITE_ENTRY             (1u << 0)
#define HFG_WINDOW_COMMIT_TABLE            (1u << 0)
#define HFG_WINDOW_STATUS_PENDING(p)       (1u << (p))

#define HFG_PON_LEAD_MASK                  0x3FFFFFFFu
#define HFG_PON_STATUS_BUSY                (1u << 0)
#define HFG_PON_STATUS_ACTIVE_SHIFT        16u
#define HFG_PON_STATUS_ACTIVE_MASK         0xFFFF0000u
#define HFG_PON_CTRL_ENABLE                (1u << 0)
#define HFG_PON_CTRL_ALLOC_ID_SHIFT        16u
#define HFG_PON_CTRL_ALLOC_ID_MASK         0xFFFF0000u
#define HFG_PON_BYTES_MASK                 0x00FFFFFFu
#define HFG_PON_COMMIT_WRITE               (1u << 0)

/* Reset values and limits. CT_LATENCY is stored as at least HFG_CT_LATENCY_MIN. The formal
   build resets PROTECTED_RESERVE to a quarter of its 16 cells. */
#define HFG_TIME_INCR_NS_RESET             0x00000002u
#define HFG_TIME_INCR_FRAC_RESET           0x5A5A5A5Au
#define HFG_PORT_BYTE_TIME_LO_RESET        0xEB851EB9u
#define HFG_PORT_BYTE_TIME_HI_RESET        0x00000051u
#define HFG_PORT_CTRL_RESET                0x00001401u
#define HFG_CT_LATENCY_RESET               0x00361B58u
#define HFG_CT_LATENCY_MIN                 0x0033C66Bu
#define HFG_SF_LATENCY_RESET               0x00C00000u
#define HFG_TOD_STEP_NS_LIMIT              999999983u
#define HFG_MIN_LATENCY_RESET              0x00600000u
#define HFG_PTP_MARGIN_RESET               0x00020000u
#define HFG_PROTECTED_RESERVE_RESET        0x00000040u

#endif
