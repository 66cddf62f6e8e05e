#ifndef RP_REGS_H
#define RP_REGS_H

/* Identification and control */
#define RP_ADDR_ID              0x0000u
#define RP_ADDR_VARIANT         0x0001u
#define RP_ADDR_CTRL            0x0002u
#define RP_ADDR_STATUS          0x0003u
#define RP_ADDR_STATUS_CLR      0x0004u
#define RP_ADDR_CMD             0x0005u
#define RP_ADDR_HOST_BANK       0x0006u

/* Datapath configuration */
#define RP_ADDR_II              0x0008u
#define RP_ADDR_EGRESS_PERIODS  0x0009u
#define RP_ADDR_EGRESS_STEP     0x000Au
#define RP_ADDR_BANK            0x000Bu

/* Self-test */
#define RP_ADDR_SIGNATURE_LO        0x000Cu
#define RP_ADDR_SIGNATURE_HI        0x000Du
#define RP_ADDR_SELFTEST_STATUS     0x000Eu
#define RP_ADDR_SIGNATURE_SEEN_LO   0x0024u
#define RP_ADDR_SIGNATURE_SEEN_HI   0x0025u
#define RP_ADDR_CNT_SELFTEST_PASS   0x0050u
#define RP_ADDR_CNT_SELFTEST_FAIL   0x0052u
#define RP_ADDR_CNT_DISPLACED       0x0054u
#define RP_SIGNATURE_CRC_POLY       0x1021u
#define RP_SIGNATURE_CRC_INIT       0xFFFFu

/* Bank program, banked */
#define RP_ADDR_PROLOGUE            0x0026u
#define RP_ADDR_KERNEL_ID           0x0027u
#define RP_ADDR_SOURCE_ID           0x0028u
#define RP_PROLOGUE_MAX             7u

/* Swap */
#define RP_ADDR_SWAP                0x0044u
#define RP_ADDR_SWAP_STATUS         0x0045u
#define RP_ADDR_SWAP_REFUSED        0x0046u
#define RP_ADDR_SWAP_COUNT          0x0047u
#define RP_ADDR_FAULT_ADDR          0x0048u
#define RP_ADDR_FAULT_WHERE         0x0049u

#define RP_SWAP_REQUEST             (1u << 0)
#define RP_SWAP_FAULT_CLR           (1u << 1)

#define RP_SWAP_STATUS_PENDING      (1u << 0)
#define RP_SWAP_STATUS_IN_PROGRESS  (1u << 1)
#define RP_SWAP_STATUS_BANK         (1u << 2)
#define RP_SWAP_STATUS_CLEAN        (1u << 3)
#define RP_SWAP_STATUS_CANCELLED    (1u << 4)
#define RP_SWAP_STATUS_TAKEN        (1u << 5)
#define RP_SWAP_STATUS_FAULT        (1u << 6)

#define RP_SWAP_REFUSED_NOT_RUN     (1u << 0)
#define RP_SWAP_REFUSED_BUSY        (1u << 1)
#define RP_SWAP_REFUSED_SOURCE      (1u << 2)
#define RP_SWAP_REFUSED_SHORT       (1u << 3)
#define RP_SWAP_REFUSED_FIT         (1u << 4)
#define RP_SWAP_REFUSED_EARLY       (1u << 5)
#define RP_SWAP_REFUSED_NOT_CLEAN   (1u << 6)

#define RP_FAULT_WHERE_TILE_MASK    0x0Fu
#define RP_FAULT_WHERE_WEIGHT       (1u << 4)

/* Uplink and readout header bank bits */
#define RP_UPLINK_HEADER_BANK       (1u << 4)
#define RP_READOUT_HEADER_BANK      (1u << 5)

/* Input link settings: W links of rows 0 to 3, N links of columns 0 to 3, E links of
   rows 0 to 3, S links of columns 0 to 3 */
#define RP_ADDR_LINK_CFG_FIRST      0x0060u
#define RP_ADDR_LINK_CFG_LAST       0x006Fu
#define RP_LINK_CFG_PAIR_LSB        0u
#define RP_LINK_CFG_PAIR_MASK       0x07u

/* Trigger variant */
#define RP_ADDR_SCORE_MEAN_FIRST    0x0100u
#define RP_ADDR_SCORE_WEIGHT_FIRST  0x0110u
#define RP_ADDR_SCORE_SHIFT         0x0120u
#define RP_ADDR_THRESHOLD           0x0121u
#define RP_ADDR_PRESCALE            0x0122u
#define RP_ADDR_RAW_STATUS          0x0123u
#define RP_ADDR_CNT_TRIGGERS        0x0130u
#define RP_ADDR_CNT_PASSED          0x0132u
#define RP_ADDR_CNT_OVERFLOW        0x0134u
#define RP_ADDR_CNT_RAW_CORRECTED   0x0136u
#define RP_ADDR_CNT_RAW_UNCORRECTED 0x0138u

/* Counters, 16 bits, low byte first */
#define RP_ADDR_CNT_FIRST                0x0010u
#define RP_ADDR_CNT_LAST                 0x001Fu
#define RP_ADDR_CNT_MISSING              0x0010u
#define RP_ADDR_CNT_DROPPED              0x0012u
#define RP_ADDR_CNT_TAG_ERRORS           0x0014u
#define RP_ADDR_CNT_LOCKSTEP_ERRORS      0x0016u
#define RP_ADDR_CNT_CONTROL_UPSETS       0x0018u
#define RP_ADDR_CNT_CONFIG_UPSETS        0x001Au
#define RP_ADDR_CNT_ECC_CORRECTED        0x001Cu
#define RP_ADDR_CNT_ECC_UNCORRECTED      0x001Eu
#define RP_COUNTERS                      8u

/* Memory access */
#define RP_ADDR_MEM_TARGET      0x0020u
#define RP_ADDR_MEM_ADDR        0x0021u
#define RP_ADDR_MEM_CMD         0x0022u
#define RP_ADDR_MEM_STATUS      0x0023u
#define RP_ADDR_MEM_DATA_FIRST  0x0030u
#define RP_ADDR_MEM_DATA_LAST   0x0043u
#define RP_MEM_DATA_BYTES       20u

/* CTRL */
#define RP_CTRL_RUN             (1u << 0)
#define RP_CTRL_LATENT_SIGNED   (1u << 1)

/* STATUS and STATUS_CLR */
#define RP_STATUS_STATE_MASK    0x07u
#define RP_STATUS_INIT_DONE     (1u << 3)
#define RP_STATUS_ALARM         (1u << 4)
#define RP_STATUS_REFUSED       (1u << 5)
#define RP_STATUS_STUCK         (1u << 6)
#define RP_STATUS_SELFTEST_REFUSED (1u << 7)

/* CMD, self-clearing */
#define RP_CMD_SOFT_RESET       (1u << 0)
#define RP_CMD_SELFTEST         (1u << 1)

/* SELFTEST_STATUS */
#define RP_SELFTEST_BUSY        (1u << 0)
#define RP_SELFTEST_DONE        (1u << 1)
#define RP_SELFTEST_PASS        (1u << 2)
#define RP_SELFTEST_FAIL        (1u << 3)

/* Sequencer state codes */
#define RP_STATE_INIT           0u
#define RP_STATE_CONFIG         1u
#define RP_STATE_ARMED          2u
#define RP_STATE_RUN            3u
#define RP_STATE_DRAIN          4u
#define RP_STATE_STOPPING       5u

/* MEM_TARGET */
#define RP_MEM_TARGET_TILE_MASK  0x0Fu
#define RP_MEM_TARGET_KIND_SHIFT 4u
#define RP_MEM_TARGET_KIND_MASK  0x30u
#define RP_MEM_KIND_SCHED        0u
#define RP_MEM_KIND_WGT          1u
#define RP_MEM_KIND_GAIN         2u
#define RP_MEM_KIND_GOLDEN       3u

/* MEM_ADDR */
#define RP_MEM_ADDR_MASK        0xFFu
#define RP_MEM_ADDR_BANK        (1u << 7)
#define RP_BANK_WORDS           128u

/* MEM_CMD */
#define RP_MEM_CMD_WRITE        (1u << 0)
#define RP_MEM_CMD_READ         (1u << 1)

/* MEM_STATUS */
#define RP_MEM_STATUS_BUSY      (1u << 0)
#define RP_MEM_STATUS_DONE      (1u << 1)
#define RP_MEM_STATUS_REFUSED   (1u << 2)
#define RP_MEM_STATUS_CE        (1u << 3)
#define RP_MEM_STATUS_UE        (1u << 4)

/* Values and ranges */
#define RP_ID_VALUE             0x52u
#define RP_VARIANT_ENCODER      0u
#define RP_VARIANT_TRIGGER      1u
#define RP_II_RESET             32u
#define RP_II_MIN               16u
#define RP_II_MAX               64u
#define RP_EGRESS_PERIODS_MAX   6u
#define RP_EGRESS_STEP_MARGIN   3u
#define RP_BANKS                2u

/* I2C target address, low three bits from the address pins */
#define RP_I2C_ADDR_BASE        0x50u

#endif
