/* vetiver-dmc register map */
#ifndef VT_DMC_REGS_H
#define VT_DMC_REGS_H

/* Control and status */
#define VT_ID                     0x0000u
#define VT_BUILD                  0x0004u
#define VT_CTRL                   0x0008u
#define VT_INIT_CTRL              0x000Cu
#define VT_STATUS                 0x0010u
#define VT_INT_STATUS             0x0014u
#define VT_INT_ENABLE             0x0018u
#define VT_CAPACITY               0x001Cu
#define VT_TIMING_COMMIT          0x0020u
#define VT_PHY_CFG                0x0024u

#define VT_ID_VALUE               0x56540100u

#define VT_CTRL_TRAFFIC_EN        (1u << 0)
#define VT_CTRL_HASH_EN           (1u << 1)
#define VT_CTRL_PAGE_POLICY_SHIFT 2
#define VT_CTRL_PAGE_POLICY_MASK  (3u << 2)
#define VT_CTRL_PAGE_OPEN         0u
#define VT_CTRL_PAGE_CLOSED       1u
#define VT_CTRL_PAGE_ADAPTIVE     2u
#define VT_CTRL_REFSB_MODE        (1u << 4)
#define VT_CTRL_TIMING_SAFE       (1u << 5)
#define VT_CTRL_PD_EN             (1u << 6)
#define VT_CTRL_SR_EN             (1u << 7)
#define VT_CTRL_SCRUB_EN          (1u << 8)
#define VT_CTRL_LAT_EN            (1u << 9)
#define VT_CTRL_LAT_PORT_SHIFT    12
#define VT_CTRL_LAT_PORT_MASK     (7u << 12)
#define VT_CTRL_RFM_COUNT_SHIFT   16
#define VT_CTRL_RFM_COUNT_MASK    (3u << 16)
#define VT_CTRL_RESET             0x00010002u

#define VT_INIT_CTRL_START        (1u << 0)
#define VT_INIT_CTRL_ZQ_EN        (1u << 8)

#define VT_STATUS_INIT_DONE       (1u << 0)
#define VT_STATUS_INIT_BUSY       (1u << 1)
#define VT_STATUS_PHY_READY       (1u << 2)
#define VT_STATUS_DRAM_RESET_N    (1u << 3)
#define VT_STATUS_COMMIT_BUSY     (1u << 4)
#define VT_STATUS_TRAFFIC_ON      (1u << 5)
#define VT_STATUS_ABO_ACTIVE_SHIFT  8
#define VT_STATUS_ALERT_STUCK_SHIFT 10
#define VT_STATUS_PD_SHIFT        12
#define VT_STATUS_SR_SHIFT        16

#define VT_INT_ECC_CE             (1u << 0)
#define VT_INT_ECC_UE             (1u << 1)
#define VT_INT_ABO                (1u << 2)
#define VT_INT_ALERT_STUCK        (1u << 3)
#define VT_INT_INIT_DONE          (1u << 4)
#define VT_INT_COMMIT_DONE        (1u << 5)

#define VT_CAPACITY_MB_MASK       0x000FFFFFu
#define VT_TIMING_COMMIT_COMMIT   (1u << 0)

#define VT_PHY_CFG_WRLAT_SHIFT    0
#define VT_PHY_CFG_WRLAT_MASK     (0xFu << 0)
#define VT_PHY_CFG_RDLAT_SHIFT    8
#define VT_PHY_CFG_RDLAT_MASK     (0x1Fu << 8)
#define VT_PHY_CFG_ALERT_LAT_SHIFT 16
#define VT_PHY_CFG_ALERT_LAT_MASK (0xFu << 16)
#define VT_PHY_CFG_RESET          0x00020804u

/* Timing set (shadowed, applied by VT_TIMING_COMMIT) */
#define VT_T_RCD                  0x0100u
#define VT_T_RP                   0x0104u
#define VT_T_RAS                  0x0108u
#define VT_T_RC                   0x010Cu
#define VT_T_RTP                  0x0110u
#define VT_T_WRP                  0x0114u
#define VT_T_RRD_S                0x0118u
#define VT_T_RRD_L                0x011Cu
#define VT_T_FAW                  0x0120u
#define VT_T_CCD_S_RD             0x0124u
#define VT_T_CCD_L_RD             0x0128u
#define VT_T_CCD_S_WR             0x012Cu
#define VT_T_CCD_L_WR             0x0130u
#define VT_T_WTR_S                0x0134u
#define VT_T_WTR_L                0x0138u
#define VT_T_RTW                  0x013Cu
#define VT_T_RANK                 0x0140u
#define VT_T_RFC                  0x0144u
#define VT_T_RFCSB                0x0148u
#define VT_T_RFM                  0x014Cu
#define VT_T_XP                   0x0150u
#define VT_T_XS                   0x0154u
#define VT_T_MRW                  0x0158u
#define VT_T_MRD                  0x015Cu
#define VT_T_PD                   0x0160u
#define VT_T_CSR                  0x0164u
#define VT_T_REFI                 0x0168u
#define VT_T_REFISB               0x016Cu

#define VT_T_RCD_RESET            52u
#define VT_T_RP_RESET             116u
#define VT_T_RAS_RESET            52u
#define VT_T_RC_RESET             167u
#define VT_T_RTP_RESET            16u
#define VT_T_WRP_RESET            90u
#define VT_T_RRD_S_RESET          8u
#define VT_T_RRD_L_RESET          16u
#define VT_T_FAW_RESET            32u
#define VT_T_CCD_S_RD_RESET       8u
#define VT_T_CCD_L_RD_RESET       16u
#define VT_T_CCD_S_WR_RESET       8u
#define VT_T_CCD_L_WR_RESET       32u
#define VT_T_WTR_S_RESET          66u
#define VT_T_WTR_L_RESET          90u
#define VT_T_RTW_RESET            16u
#define VT_T_RANK_RESET           12u
#define VT_T_RFC_RESET            512u
#define VT_T_RFCSB_RESET          416u
#define VT_T_RFM_RESET            1120u
#define VT_T_XP_RESET             24u
#define VT_T_XS_RESET             544u
#define VT_T_MRW_RESET            16u
#define VT_T_MRD_RESET            45u
#define VT_T_PD_RESET             24u
#define VT_T_CSR_RESET            48u
#define VT_T_REFI_RESET           780u
#define VT_T_REFISB_RESET         195u

/* Policy */
#define VT_REF_CFG                0x0200u
#define VT_ABO_DRAIN              0x0204u
#define VT_ABO_STUCK              0x0208u
#define VT_PD_IDLE                0x020Cu
#define VT_SR_IDLE                0x0210u
#define VT_ADAPT_IDLE             0x0214u
#define VT_AGE_CAP                0x0218u
#define VT_WR_AGE_CAP             0x021Cu
#define VT_WATERMARK              0x0220u
#define VT_SCHED_CFG              0x0224u
#define VT_EPOCH                  0x0228u
#define VT_ZQ_INTERVAL            0x022Cu
#define VT_SCRUB_INTERVAL         0x0230u
#define VT_CADENCE                0x0234u
#define VT_SAFE_ACT_CAP           0x0238u
#define VT_ROW_TURN               0x0274u

#define VT_REF_CFG_POSTPONE_SHIFT 0
#define VT_REF_CFG_PULLIN_SHIFT   4
#define VT_REF_CFG_RESET          0x88u
#define VT_ABO_DRAIN_RESET        8u
#define VT_ABO_STUCK_RESET        4096u
#define VT_PD_IDLE_RESET          64u
#define VT_SR_IDLE_RESET          8192u
#define VT_ADAPT_IDLE_RESET       32u
#define VT_AGE_CAP_RESET          512u
#define VT_WR_AGE_CAP_RESET       1024u
#define VT_WATERMARK_HIGH_SHIFT   0
#define VT_WATERMARK_LOW_SHIFT    8
#define VT_WATERMARK_RESET_LARGE  0x0818u
#define VT_WATERMARK_RESET_SMALL  0x040Cu
#define VT_SCHED_CFG_RANK_SWITCH_SHIFT 0
#define VT_SCHED_CFG_LAT_RESERVE_SHIFT 8
#define VT_SCHED_CFG_RESET        0x410u
#define VT_EPOCH_RESET            4096u
#define VT_ZQ_INTERVAL_RESET      262144u
#define VT_SCRUB_INTERVAL_RESET   4096u
#define VT_CADENCE_RESET          1560u
#define VT_SAFE_ACT_CAP_RESET     8u
#define VT_ROW_TURN_RESET         0u

/* Patrol-scrub status, per subchannel */
#define VT_SCRUB_ADDR(k)          (0x0260u + 0x4u * (k))
#define VT_SCRUB_PASS(k)          (0x0268u + 0x4u * (k))
/* Timing-safe mode */
#define VT_SAFE_FRAME             0x0240u
#define VT_SAFE_LEAD              0x0244u
#define VT_SAFE_REF_WIN           0x0248u
#define VT_SAFE_RFM_WIN           0x024Cu
#define VT_SAFE_STATUS            0x0250u
#define VT_SAFE_ENTRY             0x0254u
#define VT_SAFE_CLEAR             0x0258u
#define VT_SAFE_SLOT(s)           (0x1400u + 4u * (s))
#define VT_SAFE_SLOTS             128u

#define VT_SAFE_FRAME_SLOT_LEN_SHIFT    0
#define VT_SAFE_FRAME_FRAME_SLOTS_SHIFT 16
#define VT_SAFE_FRAME_RESET       0x00110005u
#define VT_SAFE_LEAD_RESET        40u
#define VT_SAFE_WIN_OFFSET_SHIFT  0
#define VT_SAFE_WIN_LENGTH_SHIFT  16
#define VT_SAFE_REF_WIN_RESET     0x00800040u
#define VT_SAFE_RFM_WIN_RESET     0x01900160u
#define VT_SAFE_STATUS_STATE_MASK 0x3u
#define VT_SAFE_STATE_OFF         0u
#define VT_SAFE_STATE_ENTERING    1u
#define VT_SAFE_STATE_ON          2u
#define VT_SAFE_STATE_LEAVING     3u
#define VT_SAFE_STATUS_CONFIG_ERR_SHIFT 4
#define VT_SAFE_ENTRY_MASK        0x00FFFFFFu
#define VT_SAFE_CLEAR_CONFIG_ERR  (1u << 0)
#define VT_SAFE_SLOT_OWNER_SHIFT  0
#define VT_SAFE_SLOT_DIR_SHIFT    4
#define VT_SAFE_SLOT_DIR_IDLE     0u
#define VT_SAFE_SLOT_DIR_READ     1u
#define VT_SAFE_SLOT_DIR_WRITE    2u
#define VT_SAFE_SLOT_BG_SHIFT     8
#define VT_SAFE_SLOT_RANK_SHIFT   12

/* Per-port QoS */
#define VT_QOS_BASE(n)            (0x0400u + 0x20u * (n))
#define VT_QOS_QUANTUM(n)         (VT_QOS_BASE(n) + 0x00u)
#define VT_QOS_BYTE_RATE(n)       (VT_QOS_BASE(n) + 0x04u)
#define VT_QOS_BYTE_BURST(n)      (VT_QOS_BASE(n) + 0x08u)
#define VT_QOS_ACT_RATE(n)        (VT_QOS_BASE(n) + 0x0Cu)
#define VT_QOS_ACT_BURST(n)       (VT_QOS_BASE(n) + 0x10u)
#define VT_QOS_QCAP(n)            (VT_QOS_BASE(n) + 0x14u)
#define VT_QOS_ACT_COUNT(n)       (VT_QOS_BASE(n) + 0x18u)
#define VT_QOS_ABO_COST(n)        (VT_QOS_BASE(n) + 0x1Cu)

#define VT_QOS_QUANTUM_RESET      256u
#define VT_QOS_BYTE_RATE_RESET    0x2000u
#define VT_QOS_BYTE_BURST_RESET   4096u
#define VT_QOS_ACT_RATE_RESET     0xFFFFu
#define VT_QOS_ACT_BURST_RESET    32u
#define VT_QOS_QCAP_RQ_SHIFT      0
#define VT_QOS_QCAP_WQ_SHIFT      8
#define VT_QOS_QCAP_RESET_LARGE   0x2040u
#define VT_QOS_QCAP_RESET_SMALL   0x1020u

/* ECC log, per subchannel */
#define VT_ECC_BASE(k)            (0x0800u + 0x40u * (k))
#define VT_ECC_CE_COUNT(k)        (VT_ECC_BASE(k) + 0x00u)
#define VT_ECC_UE_COUNT(k)        (VT_ECC_BASE(k) + 0x04u)
#define VT_ECC_CE_ADDR(k)         (VT_ECC_BASE(k) + 0x08u)
#define VT_ECC_CE_SYND_LO(k)      (VT_ECC_BASE(k) + 0x0Cu)
#define VT_ECC_CE_SYND_HI(k)      (VT_ECC_BASE(k) + 0x10u)
#define VT_ECC_UE_ADDR(k)         (VT_ECC_BASE(k) + 0x14u)
#define VT_ECC_UE_SYND_LO(k)      (VT_ECC_BASE(k) + 0x18u)
#define VT_ECC_UE_SYND_HI(k)      (VT_ECC_BASE(k) + 0x1Cu)
#define VT_ECC_CLEAR(k)           (VT_ECC_BASE(k) + 0x20u)
#define VT_ECC_ADDR_VALID         (1u << 31)

/* ACT governor */
#define VT_ACTGOV_SEL             0x0900u
#define VT_ACTGOV_COUNT           0x0904u
#define VT_ABO_MAX_RANK           0x0908u
#define VT_ABO_MAX_BANK           0x090Cu
#define VT_ABO_MAX_CLEAR          0x0910u
#define VT_ABO_COUNT              0x0914u

/* ACT throttle */
#define VT_THROTTLE               0x023Cu
#define VT_THROTTLE_FLOOR_SHIFT   0
#define VT_THROTTLE_FLOOR_MASK    0xFFFFu
#define VT_THROTTLE_STEP_SHIFT    16
#define VT_THROTTLE_STEP_MASK     (0xFu << 16)
#define VT_THROTTLE_EN            (1u << 24)
#define VT_THROTTLE_RESET         0x01020480u
#define VT_THROTTLE_RATE(n)       (0x0920u + 4u * (n))

/* Init and ZQ tables */
#define VT_INIT_TABLE(n)          (0x1000u + 8u * (n))
#define VT_ZQ_TABLE(n)            (0x1100u + 8u * (n))
#define VT_INIT_TABLE_ENTRIES     32u
#define VT_ZQ_TABLE_ENTRIES       16u
#define VT_TBL_CMD_MRW            0u
#define VT_TBL_CMD_MRR            1u
#define VT_TBL_CMD_WAIT           2u
#define VT_TBL_CMD_END            3u
#define VT_TBL_RANK_MASK_SHIFT    4
#define VT_TBL_MA_SHIFT           8
#define VT_TBL_OP_SHIFT           16

#define VT_MRR_DATA               0x1200u

#endif
