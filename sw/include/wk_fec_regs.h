/* Wakefield-FEC registers, descriptor and completion formats */
#ifndef WK_FEC_REGS_H
#define WK_FEC_REGS_H

#include <stdint.h>

/* Global registers, byte offsets. Registers without a _RESET value below reset to 0,
   and the interleaver read-back registers show the default table. */
#define WK_REG_ID 0x000u
#define WK_REG_CAPS 0x004u
#define WK_REG_CTRL 0x008u
#define WK_REG_STATUS 0x00Cu
#define WK_REG_WDOG_LIMIT 0x010u
#define WK_REG_SB_BASE_LO 0x014u
#define WK_REG_SB_BASE_HI 0x018u
#define WK_REG_SB_STRIDE 0x01Cu
#define WK_REG_TBL_INDEX 0x020u
#define WK_REG_TBL_P 0x024u
#define WK_REG_TBL_Q01 0x028u
#define WK_REG_TBL_Q23 0x02Cu
#define WK_REG_TBL_COMMIT 0x030u
#define WK_REG_TBL_RD_P 0x034u
#define WK_REG_TBL_RD_Q01 0x038u
#define WK_REG_TBL_RD_Q23 0x03Cu
#define WK_REG_WR_DRAIN 0x040u

#define WK_ID_VALUE 0x57464543u

/* CAPS. Up to release 1.1 the queue count took bits 15:8, whose upper four bits were zero. */
#define WK_CAPS_DECODERS_SHIFT 0
#define WK_CAPS_DECODERS_MASK 0x000000FFu
#define WK_CAPS_QUEUES_SHIFT 8
#define WK_CAPS_QUEUES_MASK 0x00000F00u
#define WK_CAPS_LOG_MAP (1u << 12) /* decode jobs take the log-MAP option */
#define WK_CAPS_SOFT_OUT (1u << 13) /* decode jobs take the soft-output export */
#define WK_CAPS_KMAX64_SHIFT 16
#define WK_CAPS_KMAX64_MASK 0x00FF0000u
#define WK_CAPS_VERSION_SHIFT 24
#define WK_CAPS_VERSION_MASK 0xFF000000u
#define WK_CAPS_MINOR_SHIFT 24
#define WK_CAPS_MINOR_MASK 0x0F000000u
#define WK_CAPS_MAJOR_SHIFT 28
#define WK_CAPS_MAJOR_MASK 0xF0000000u
#define WK_CAPS_VERSION_1_1 0x11u
#define WK_CAPS_VERSION_1_2 0x12u
#define WK_CAPS_VERSION_1_3 0x13u
#define WK_CAPS_FULL 0x13803408u
#define WK_CAPS_TWO_DECODERS 0x13803402u

/* CTRL and STATUS */
#define WK_CTRL_ENABLE (1u << 0)
#define WK_STATUS_IDLE (1u << 0)
#define WK_STATUS_TBL_BUSY (1u << 1)
#define WK_STATUS_RESET 0x00000001u

/* WDOG_LIMIT */
#define WK_WDOG_LIMIT_MASK 0x0000FFFFu
#define WK_WDOG_LIMIT_RESET 2000u

/* SB_BASE and SB_STRIDE, bits 4:0 do not take part in addresses */
#define WK_SB_BASE_HI_MASK 0x0000FFFFu
#define WK_SB_ALIGN 32u
#define WK_SB_STRIDE_MIN 32768u

/* Interleaver table staging and read-back. TBL_INDEX.BANK selects the bank that a commit
   writes and that the read-back registers show. */
#define WK_TBL_INDEX_MASK 0x0000007Fu
#define WK_TBL_INDEX_BANK_SHIFT 7
#define WK_TBL_INDEX_BANK (1u << 7)
#define WK_TBL_BANK_BINARY 0u
#define WK_TBL_BANK_DB 1u
#define WK_TBL_ENTRIES 128u
#define WK_TBL_FIELD_MASK 0x1FFFu
#define WK_TBL_LO_SHIFT 0
#define WK_TBL_HI_SHIFT 16
#define WK_TBL_COMMIT_START (1u << 0)
#define WK_TBL_COMMIT_BUSY (1u << 0)
#define WK_TBL_COMMIT_OK (1u << 1)
#define WK_TBL_COMMIT_CF (1u << 2)
#define WK_TBL_RD_P_OK (1u << 16)
#define WK_TBL_RD_P_CF (1u << 17)

/* WR_DRAIN */
#define WK_WR_DRAIN_MASK 0x0000000Fu

/* Queue pages: queue q at 0x100 x (q + 1) */
#define WK_NUM_QUEUES 4u
#define WK_QUEUE_PAGE(q) (0x100u * ((uint32_t)(q) + 1u))
#define WK_QREG(q, offset) (WK_QUEUE_PAGE(q) + (offset))

#define WK_QR_DQ_BASE_LO 0x00u
#define WK_QR_DQ_BASE_HI 0x04u
#define WK_QR_DQ_SIZE 0x08u
#define WK_QR_DQ_HEAD 0x0Cu
#define WK_QR_DQ_TAIL 0x10u
#define WK_QR_CQ_BASE_LO 0x14u
#define WK_QR_CQ_BASE_HI 0x18u
#define WK_QR_CQ_SIZE 0x1Cu
#define WK_QR_CQ_PROD 0x20u
#define WK_QR_CQ_CONS 0x24u
#define WK_QR_PRIO 0x28u
#define WK_QR_COAL_COUNT 0x2Cu
#define WK_QR_COAL_TIMER 0x30u
#define WK_QR_CTRL 0x34u
#define WK_QR_STATUS 0x38u
#define WK_QR_INT_CAUSE 0x3Cu
#define WK_QR_INT_MASK 0x40u

/* Ring registers */
#define WK_RING_BASE_HI_MASK 0x0000FFFFu
#define WK_DQ_ALIGN 64u
#define WK_CQ_ALIGN 32u
#define WK_RING_SIZE_MASK 0x00001FFFu
#define WK_RING_INDEX_MASK 0x00000FFFu
#define WK_RING_SIZE_MIN 2u
#define WK_RING_SIZE_MAX 4096u

/* PRIO */
#define WK_PRIO_STRICT (1u << 0)
#define WK_PRIO_WEIGHT_SHIFT 8
#define WK_PRIO_WEIGHT_MASK 0x0000FF00u
#define WK_PRIO_RESET 0x00000100u

/* Coalescing */
#define WK_COAL_COUNT_MASK 0x0000FFFFu
#define WK_COAL_COUNT_RESET 1u
#define WK_COAL_TIMER_MASK 0x00FFFFFFu

/* Queue CTRL and STATUS */
#define WK_QCTRL_ENABLE (1u << 0)
#define WK_QCTRL_RESET (1u << 1)
#define WK_QSTATUS_ACTIVE (1u << 0)
#define WK_QSTATUS_ERROR (1u << 1)
#define WK_QSTATUS_RESET_DONE (1u << 2)
#define WK_QSTATUS_RESET_BUSY (1u << 3)
#define WK_QSTATUS_INFLIGHT_SHIFT 8
#define WK_QSTATUS_INFLIGHT_MASK 0x0000FF00u

/* INT_CAUSE and INT_MASK */
#define WK_INT_COUNT (1u << 0)
#define WK_INT_TIMER (1u << 1)
#define WK_INT_ERROR (1u << 2)
#define WK_INT_RESET_DONE (1u << 3)
#define WK_INT_ALL 0x0000000Fu
#define WK_INT_MASK_RESET 0x0000000Fu

/* Descriptor: 64 bytes, sixteen little-endian words */
typedef struct {
  uint32_t word[16];
} wk_desc_t;

#define WK_DESC_BYTES 64u

/* Word 0 */
#define WK_DESC_OPCODE_SHIFT 0
#define WK_DESC_OPCODE_MASK 0x000000FFu
#define WK_DESC_COMBINE (1u << 8)
#define WK_DESC_HARQ (1u << 9)
#define WK_DESC_NDI (1u << 10)
#define WK_DESC_EARLY_TERM (1u << 11)
#define WK_DESC_CODE (1u << 12) /* 0 binary code, 1 double-binary tail-biting code */
#define WK_DESC_LOG_MAP (1u << 13) /* decode: 0 max-log-MAP, 1 log-MAP correction */
#define WK_DESC_EXPORT (1u << 14) /* decode: write the soft output to SOFT_ADDR */
#define WK_DESC_MAX_ITER_SHIFT 16
#define WK_DESC_MAX_ITER_MASK 0x001F0000u
#define WK_DESC_RV_SHIFT 24
#define WK_DESC_RV_MASK 0x0F000000u

/* Word 1 */
#define WK_DESC_K_SHIFT 0
#define WK_DESC_K_MASK 0x00003FFFu
#define WK_DESC_TAG_SHIFT 16
#define WK_DESC_TAG_MASK 0xFFFF0000u

/* Word 2 */
#define WK_DESC_E_SHIFT 0
#define WK_DESC_E_MASK 0x00007FFFu

/* Word 3 */
#define WK_DESC_PID_SHIFT 0
#define WK_DESC_PID_MASK 0x000000FFu
#define WK_DESC_SEQ_SHIFT 16
#define WK_DESC_SEQ_MASK 0xFFFF0000u

/* Words 4 to 7: buffer addresses, bits 31:0 then bits 47:32 */
#define WK_DESC_IN_ADDR_LO 4
#define WK_DESC_IN_ADDR_HI 5
#define WK_DESC_OUT_ADDR_LO 6
#define WK_DESC_OUT_ADDR_HI 7
#define WK_DESC_ADDR_HI_MASK 0x0000FFFFu

/* Words 8 and 9: SOFT_ADDR of a decode with EXPORT, reserved otherwise. Words 10 to 15 are
   reserved. */
#define WK_DESC_SOFT_ADDR_LO 8
#define WK_DESC_SOFT_ADDR_HI 9

#define WK_OP_DECODE 1u
#define WK_OP_ENCODE 2u

#define WK_K_MIN 256u
#define WK_K_MAX 8192u
#define WK_K_STEP 64u
#define WK_K_NO_CIRCULATION 448u /* a double-binary job whose K is a multiple is refused */
#define WK_MAX_ITER_MAX 16u
#define WK_RV_MAX 3u
#define WK_NUM_PROCESSES 256u

/* Completion record: 32 bytes, eight little-endian words, words 3 to 7 zero */
typedef struct {
  uint32_t word[8];
} wk_cpl_t;

#define WK_CPL_BYTES 32u

/* Word 0 */
#define WK_CPL_STATUS_SHIFT 0
#define WK_CPL_STATUS_MASK 0x000000FFu
#define WK_CPL_FLAGS_SHIFT 8
#define WK_CPL_FLAGS_MASK 0x0000FF00u
#define WK_CPL_DETAIL_SHIFT 16
#define WK_CPL_DETAIL_MASK 0x00FF0000u
#define WK_CPL_HALF_ITERS_SHIFT 24
#define WK_CPL_HALF_ITERS_MASK 0xFF000000u

/* Word 1 */
#define WK_CPL_TAG_SHIFT 0
#define WK_CPL_TAG_MASK 0x0000FFFFu
#define WK_CPL_INDEX_SHIFT 16
#define WK_CPL_INDEX_MASK 0x0FFF0000u

/* Word 2 */
#define WK_CPL_CRC_REM_SHIFT 0
#define WK_CPL_CRC_REM_MASK 0x00FFFFFFu

/* FLAGS bits */
#define WK_FLAG_SB_DISCARDED (1u << 0)
#define WK_FLAG_IL_CONFLICT (1u << 1)
#define WK_FLAG_CRC_PASS (1u << 2)
#define WK_FLAG_WRITES_PENDING (1u << 3)

/* STATUS codes */
#define WK_STATUS_OK 0u
#define WK_STATUS_CRC_FAIL 1u
#define WK_STATUS_DESC_INVALID 2u
#define WK_STATUS_TABLE_INVALID 3u
#define WK_STATUS_DMA_READ_ERROR 4u
#define WK_STATUS_DMA_WRITE_ERROR 5u
#define WK_STATUS_TIMEOUT 6u

/* DETAIL of DESC_INVALID: field codes in validation order */
#define WK_FIELD_OPCODE 1u
#define WK_FIELD_K 2u
#define WK_FIELD_E 3u
#define WK_FIELD_RV 4u
#define WK_FIELD_MAX_ITER 5u
#define WK_FIELD_HARQ 6u
#define WK_FIELD_RESERVED 7u
#define WK_FIELD_ADDRESS 8u
#define WK_FIELD_CIRCULATION 9u
#define WK_FIELD_LOG_MAP 10u
#define WK_FIELD_EXPORT 11u

/* DETAIL of DMA errors and TIMEOUT: phases */
#define WK_PHASE_DESC_READ 1u
#define WK_PHASE_RECORD_READ 2u
#define WK_PHASE_LLR_READ 3u
#define WK_PHASE_PAYLOAD_READ 4u
#define WK_PHASE_DECODED_OUTPUT 5u
#define WK_PHASE_RECORD_WRITE 6u
#define WK_PHASE_ENCODED_OUTPUT 7u
#define WK_PHASE_DECODE 8u
#define WK_PHASE_ENCODE 9u
#define WK_PHASE_SOFT_OUTPUT 10u

/* HARQ record header, byte offsets within the record */
#define WK_SB_HEADER_BYTES 32u
#define WK_SB_MAGIC 0x31425357u
#define WK_SB_OFF_MAGIC 0u
#define WK_SB_OFF_PID 4u
#define WK_SB_OFF_FLAGS 5u
#define WK_SB_OFF_K 6u
#define WK_SB_OFF_SEQ 8u
#define WK_SB_OFF_CRC32 28u
#define WK_SB_FLAG_NDI (1u << 0)
#define WK_SB_FLAG_CODE (1u << 1) /* set in a double-binary record */
#define WK_SB_NCB(k) (3u * (k) + 12u)
#define WK_SB_NCB_DB(k) (3u * (k))
#define WK_SB_NCB_CODE(db, k) ((db) ? WK_SB_NCB_DB(k) : WK_SB_NCB(k))

#endif
