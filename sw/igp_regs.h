/* Igil-PUF register map */

#ifndef IGP_REGS_H
#define IGP_REGS_H

/* Register offsets from the block base, in bytes */
#define IGP_REG_ID           0x000u
#define IGP_REG_STATUS       0x004u
#define IGP_REG_INTR_STATE   0x008u
#define IGP_REG_INTR_ENABLE  0x00Cu
#define IGP_REG_INTR_TEST    0x010u
#define IGP_REG_CMD          0x014u
#define IGP_REG_RESULT       0x018u
#define IGP_REG_ZEROIZE      0x01Cu
#define IGP_REG_DISCARDED    0x020u
#define IGP_REG_NVM_BASE     0x024u
#define IGP_REG_BUS_RETRY    0x028u
#define IGP_REG_PWR_TIMEOUT  0x02Cu
#define IGP_REG_PWR_SETTLE   0x030u
#define IGP_REG_PWR_OFF      0x034u
#define IGP_REG_HEALTH_HW    0x038u
#define IGP_REG_HEALTH_STUCK 0x03Cu
#define IGP_REG_ALERT_CAUSE  0x040u
#define IGP_REG_ALERT_CLEAR  0x044u
#define IGP_REG_VAULT_STATUS 0x048u
#define IGP_REG_SLOT_POLICY  0x04Cu
#define IGP_REG_AGE_CTRL     0x050u
#define IGP_REG_LABEL0       0x060u
#define IGP_LABEL_COUNT      8u
#define IGP_REG_LABEL(i)     (IGP_REG_LABEL0 + 4u * (i))
#define IGP_REG_RO_CTRL       0x080u
#define IGP_REG_RO_THRESH_LO  0x084u
#define IGP_REG_RO_THRESH_HI  0x088u
#define IGP_REG_RO_WINDOW_MIN 0x08Cu
#define IGP_REG_RO_WINDOW_MAX 0x090u
#define IGP_REG_MEASURE0      0x0A0u
#define IGP_MEASURE_COUNT     8u
#define IGP_REG_MEASURE(i)    (IGP_REG_MEASURE0 + 4u * (i))
#define IGP_REG_ATTEST_OUT0   0x0C0u
#define IGP_ATTEST_OUT_COUNT  16u
#define IGP_REG_ATTEST_OUT(i) (IGP_REG_ATTEST_OUT0 + 4u * (i))

/* Reset values */
#define IGP_ID_RESET           0x49475001u
#define IGP_STATUS_RESET       0x00000400u
#define IGP_INTR_STATE_RESET   0x00000000u
#define IGP_INTR_ENABLE_RESET  0x00000000u
#define IGP_INTR_TEST_RESET    0x00000000u
#define IGP_CMD_RESET          0x00000000u
#define IGP_RESULT_RESET       0x00000000u
#define IGP_ZEROIZE_RESET      0x00000000u
#define IGP_DISCARDED_RESET    0x00000000u
#define IGP_NVM_BASE_RESET     0x00000000u
#define IGP_BUS_RETRY_RESET    3u
#define IGP_PWR_TIMEOUT_RESET  1000u
#define IGP_PWR_SETTLE_RESET   64u
#define IGP_PWR_OFF_RESET      256u
#define IGP_HEALTH_HW_RESET    0x06BC0504u
#define IGP_HEALTH_STUCK_RESET 1u
#define IGP_ALERT_CAUSE_RESET  0x00000000u
#define IGP_ALERT_CLEAR_RESET  0x00000000u
#define IGP_VAULT_STATUS_RESET 0x00000000u
#define IGP_SLOT_POLICY_RESET  0x00000000u
#define IGP_AGE_CTRL_RESET     0x00000001u
#define IGP_LABEL_RESET        0x00000000u
#define IGP_RO_CTRL_RESET       0x012C0C00u
#define IGP_RO_THRESH_LO_RESET  0x012D007Bu
#define IGP_RO_THRESH_HI_RESET  0x000002ACu
#define IGP_RO_WINDOW_MIN_RESET 0x00010000u
#define IGP_RO_WINDOW_MAX_RESET 0x00080000u
#define IGP_MEASURE_RESET       0x00000000u
#define IGP_ATTEST_OUT_RESET    0x00000000u

/* STATUS */
#define IGP_STATUS_BUSY_SHIFT         0u
#define IGP_STATUS_BUSY_MASK          (0x1u << 0)
#define IGP_STATUS_CMD_COUNT_SHIFT    1u
#define IGP_STATUS_CMD_COUNT_MASK     (0x7u << 1)
#define IGP_STATUS_RES_COUNT_SHIFT    4u
#define IGP_STATUS_RES_COUNT_MASK     (0x7u << 4)
#define IGP_STATUS_ROOT_VALID_SHIFT   7u
#define IGP_STATUS_ROOT_VALID_MASK    (0x1u << 7)
#define IGP_STATUS_LOCKED_SHIFT       8u
#define IGP_STATUS_LOCKED_MASK        (0x1u << 8)
#define IGP_STATUS_ZEROIZE_BUSY_SHIFT 9u
#define IGP_STATUS_ZEROIZE_BUSY_MASK  (0x1u << 9)
#define IGP_STATUS_WIPE_BUSY_SHIFT    10u
#define IGP_STATUS_WIPE_BUSY_MASK     (0x1u << 10)
#define IGP_STATUS_FATAL_SHIFT        11u
#define IGP_STATUS_FATAL_MASK         (0x1u << 11)

/* INTR_STATE, INTR_ENABLE and INTR_TEST */
#define IGP_INTR_STATE_RESULT_SHIFT       0u
#define IGP_INTR_STATE_RESULT_MASK        (0x1u << 0)
#define IGP_INTR_STATE_ZEROIZE_DONE_SHIFT 1u
#define IGP_INTR_STATE_ZEROIZE_DONE_MASK  (0x1u << 1)
#define IGP_INTR_STATE_ALERT_SHIFT        2u
#define IGP_INTR_STATE_ALERT_MASK         (0x1u << 2)
#define IGP_INTR_ALL                      0x7u

/* CMD */
#define IGP_CMD_OPCODE_SHIFT 0u
#define IGP_CMD_OPCODE_MASK  (0xFu << 0)
#define IGP_CMD_SLOT_SHIFT   4u
#define IGP_CMD_SLOT_MASK    (0x7u << 4)
#define IGP_CMD_PARENT_SHIFT 8u
#define IGP_CMD_PARENT_MASK  (0xFu << 8)
#define IGP_CMD_POLICY_SHIFT 12u
#define IGP_CMD_POLICY_MASK  (0xFu << 12)
#define IGP_CMD(opcode, slot, parent, policy)                                  \
  ((((opcode) << IGP_CMD_OPCODE_SHIFT) & IGP_CMD_OPCODE_MASK) |                \
   (((slot) << IGP_CMD_SLOT_SHIFT) & IGP_CMD_SLOT_MASK) |                      \
   (((parent) << IGP_CMD_PARENT_SHIFT) & IGP_CMD_PARENT_MASK) |                \
   (((policy) << IGP_CMD_POLICY_SHIFT) & IGP_CMD_POLICY_MASK))

/* RESULT */
#define IGP_RESULT_STATUS_SHIFT 0u
#define IGP_RESULT_STATUS_MASK  (0xFFu << 0)
#define IGP_RESULT_OPCODE_SHIFT 8u
#define IGP_RESULT_OPCODE_MASK  (0xFu << 8)
#define IGP_RESULT_VALID_SHIFT  31u
#define IGP_RESULT_VALID_MASK   (0x1u << 31)

/* ZEROIZE and DISCARDED */
#define IGP_ZEROIZE_START        0x1u
#define IGP_DISCARDED_COUNT_MASK 0x7u

/* Configuration registers, writable only while STATUS.busy is clear */
#define IGP_NVM_BASE_MASK          0xFFFFFFC0u
#define IGP_BUS_RETRY_LIMIT_MASK   0xFu
#define IGP_PWR_TIMEOUT_MASK       0xFFFFu
#define IGP_PWR_SETTLE_MASK        0xFFFFu
#define IGP_PWR_OFF_MASK           0xFFFFu
#define IGP_HEALTH_HW_MIN_SHIFT    0u
#define IGP_HEALTH_HW_MIN_MASK     (0x1FFFu << 0)
#define IGP_HEALTH_HW_MAX_SHIFT    16u
#define IGP_HEALTH_HW_MAX_MASK     (0x1FFFu << 16)
#define IGP_HEALTH_STUCK_MASK      0xFFu
#define IGP_AGE_CTRL_ENABLE_SHIFT  0u
#define IGP_AGE_CTRL_ENABLE_MASK   (0x1u << 0)
#define IGP_AGE_CTRL_DWELL_SHIFT   16u
#define IGP_AGE_CTRL_DWELL_MASK    (0xFFFFu << 16)

/* Ring-oscillator configuration, also writable only while STATUS.busy is clear */
#define IGP_RO_CTRL_SOURCE_SHIFT       0u
#define IGP_RO_CTRL_SOURCE_MASK        (0x1u << 0)
#define IGP_RO_CTRL_GATE_SHIFT         8u
#define IGP_RO_CTRL_GATE_MASK          (0xFu << 8)
#define IGP_RO_CTRL_CLASS0_MAX_SHIFT   16u
#define IGP_RO_CTRL_CLASS0_MAX_MASK    (0x1FFFu << 16)
#define IGP_RO_SOURCE_SRAM             0u
#define IGP_RO_SOURCE_RO               1u
#define IGP_RO_GATE_MIN                10u
#define IGP_RO_GATE_MAX                12u
#define IGP_RO_THRESH_LO_T1_SHIFT      0u
#define IGP_RO_THRESH_LO_T1_MASK       (0xFFFFu << 0)
#define IGP_RO_THRESH_LO_T2_SHIFT      16u
#define IGP_RO_THRESH_LO_T2_MASK       (0xFFFFu << 16)
#define IGP_RO_THRESH_HI_T3_SHIFT      0u
#define IGP_RO_THRESH_HI_T3_MASK       (0xFFFFu << 0)
#define IGP_RO_WINDOW_MIN_MASK         0xFFFFFu
#define IGP_RO_WINDOW_MAX_MASK         0xFFFFFu

/* ALERT_CAUSE and ALERT_CLEAR */
#define IGP_ALERT_CAUSE_RECOV_SHIFT 0u
#define IGP_ALERT_CAUSE_RECOV_MASK  (0xFu << 0)
#define IGP_ALERT_CAUSE_FATAL_SHIFT 16u
#define IGP_ALERT_CAUSE_FATAL_MASK  (0x1Fu << 16)
#define IGP_ALERT_RECOV_POWER       (0x1u << 0)
#define IGP_ALERT_RECOV_HEALTH      (0x1u << 1)
#define IGP_ALERT_RECOV_BUS         (0x1u << 2)
#define IGP_ALERT_RECOV_SIDELOAD    (0x1u << 3)
#define IGP_ALERT_FATAL_FSM         (0x1u << 16)
#define IGP_ALERT_FATAL_MISMATCH    (0x1u << 17)
#define IGP_ALERT_FATAL_FAULT       (0x1u << 18)
#define IGP_ALERT_FATAL_LOCKSTEP    (0x1u << 19)
#define IGP_ALERT_FATAL_KEYSTREAM   (0x1u << 20)

/* VAULT_STATUS and SLOT_POLICY */
#define IGP_VAULT_STATUS_SLOT_VALID_SHIFT  0u
#define IGP_VAULT_STATUS_SLOT_VALID_MASK   (0xFFu << 0)
#define IGP_VAULT_STATUS_SLOT_LOCKED_SHIFT 8u
#define IGP_VAULT_STATUS_SLOT_LOCKED_MASK  (0xFFu << 8)
#define IGP_VAULT_STATUS_ROOT_VALID_SHIFT  16u
#define IGP_VAULT_STATUS_ROOT_VALID_MASK   (0x1u << 16)
#define IGP_SLOT_POLICY_SHIFT(slot)        (4u * (slot))
#define IGP_SLOT_POLICY_MASK(slot)         (0xFu << IGP_SLOT_POLICY_SHIFT(slot))

/* Opcodes */
#define IGP_OP_ENROLL      1u
#define IGP_OP_RECONSTRUCT 2u
#define IGP_OP_DERIVE      3u
#define IGP_OP_LOCK        4u
#define IGP_OP_ATTEST_KEY  5u
#define IGP_OP_ATTEST_SIGN 6u
#define IGP_OP_MEASURE     7u

/* ATTEST_OUT: words 0 to 7 hold x of Q or r, words 8 to 15 y of Q or s, each value
   most significant word first */
#define IGP_ATTEST_OUT_FIRST  0u
#define IGP_ATTEST_OUT_SECOND 8u

/* Derive parent of the root key */
#define IGP_PARENT_ROOT 8u

/* Slot policy */
#define IGP_POLICY_PORT_SHIFT  0u
#define IGP_POLICY_PORT_MASK   (0x3u << 0)
#define IGP_POLICY_EXPORTABLE  (0x1u << 2)
#define IGP_POLICY_LOCK        (0x1u << 3)

/* Result status codes */
#define IGP_ST_OK              0x00u
#define IGP_ST_ERR_POWER       0x01u
#define IGP_ST_ERR_HEALTH      0x02u
#define IGP_ST_ERR_BUS         0x03u
#define IGP_ST_ERR_HEADER      0x04u
#define IGP_ST_ERR_DECODE      0x05u
#define IGP_ST_ERR_TAG         0x06u
#define IGP_ST_ERR_NO_ROOT     0x07u
#define IGP_ST_ERR_SLOT_LOCKED 0x08u
#define IGP_ST_ERR_PARENT      0x09u
#define IGP_ST_ERR_LOCKED      0x0Au
#define IGP_ST_ERR_FAULT       0x0Bu
#define IGP_ST_ERR_RETRY       0x0Cu

#endif /* IGP_REGS_H */
