/* Trowbridge-NVMe BAR0 registers, queue entries and status codes */
#ifndef TNV_REGS_H
#define TNV_REGS_H

#include <stdint.h>

/* BAR0 offsets */
#define TNV_REG_CAP 0x0000u
#define TNV_REG_VS 0x0008u
#define TNV_REG_INTMS 0x000Cu
#define TNV_REG_INTMC 0x0010u
#define TNV_REG_CC 0x0014u
#define TNV_REG_CSTS 0x001Cu
#define TNV_REG_NSSR 0x0020u
#define TNV_REG_AQA 0x0024u
#define TNV_REG_ASQ 0x0028u
#define TNV_REG_ACQ 0x0030u

/* 64-bit registers are two 32-bit halves, the high half at offset + 4 */
#define TNV_REG_HI(offset) ((offset) + 4u)

/* Doorbells, stride 4 bytes */
#define TNV_DB_BASE 0x1000u
#define TNV_DB_END 0x4000u
#define TNV_SQ_TDBL(qid) (TNV_DB_BASE + 8u * (uint32_t)(qid))
#define TNV_CQ_HDBL(qid) (TNV_DB_BASE + 8u * (uint32_t)(qid) + 4u)
#define TNV_DB_VALUE_MASK 0xFFFFu

/* MSI-X table and pending bit array */
#define TNV_MSIX_TABLE 0x4000u
#define TNV_MSIX_ENTRY_SIZE 16u
#define TNV_MSIX_ENTRY(vec) \
  (TNV_MSIX_TABLE + TNV_MSIX_ENTRY_SIZE * (uint32_t)(vec))
#define TNV_MSIX_ADDR_LO 0x0u
#define TNV_MSIX_ADDR_HI 0x4u
#define TNV_MSIX_DATA 0x8u
#define TNV_MSIX_VCTRL 0xCu
#define TNV_MSIX_VCTRL_MASK 0x1u
#define TNV_MSIX_MAX_VECTORS 512u

#define TNV_MSIX_PBA 0x6000u
#define TNV_MSIX_PBA_QWORD(vec) (TNV_MSIX_PBA + 8u * ((uint32_t)(vec) / 64u))
#define TNV_MSIX_PBA_BIT(vec) ((uint64_t)1 << ((uint32_t)(vec) % 64u))

/* CAP */
#define TNV_CAP_MQES_SHIFT 0
#define TNV_CAP_MQES_MASK 0xFFFFull
#define TNV_CAP_CQR_SHIFT 16
#define TNV_CAP_CQR_MASK 0x1ull
#define TNV_CAP_AMS_SHIFT 17
#define TNV_CAP_AMS_MASK 0x3ull
#define TNV_CAP_AMS_WRR 0x1ull
#define TNV_CAP_TO_SHIFT 24
#define TNV_CAP_TO_MASK 0xFFull
#define TNV_CAP_DSTRD_SHIFT 32
#define TNV_CAP_DSTRD_MASK 0xFull
#define TNV_CAP_NSSRS_SHIFT 36
#define TNV_CAP_NSSRS_MASK 0x1ull
#define TNV_CAP_CSS_SHIFT 37
#define TNV_CAP_CSS_MASK 0xFFull
#define TNV_CAP_CSS_NVM 0x01ull
#define TNV_CAP_BPS_SHIFT 45
#define TNV_CAP_BPS_MASK 0x1ull
#define TNV_CAP_MPSMIN_SHIFT 48
#define TNV_CAP_MPSMIN_MASK 0xFull
#define TNV_CAP_MPSMAX_SHIFT 52
#define TNV_CAP_MPSMAX_MASK 0xFull
#define TNV_CAP_CMBS_SHIFT 57
#define TNV_CAP_CMBS_MASK 0x1ull
#define TNV_CAP_FIELD(cap, name) \
  (((uint64_t)(cap) >> TNV_CAP_##name##_SHIFT) & TNV_CAP_##name##_MASK)
#define TNV_CAP_RESET 0x000000201403FFFFull

/* VS */
#define TNV_VS_RESET 0x00020000u

/* CC */
#define TNV_CC_EN_SHIFT 0
#define TNV_CC_EN_MASK 0x1u
#define TNV_CC_CSS_SHIFT 4
#define TNV_CC_CSS_MASK 0x7u
#define TNV_CC_CSS_NVM 0x0u
#define TNV_CC_MPS_SHIFT 7
#define TNV_CC_MPS_MASK 0xFu
#define TNV_CC_AMS_SHIFT 11
#define TNV_CC_AMS_MASK 0x7u
#define TNV_CC_AMS_RR 0x0u
#define TNV_CC_AMS_WRR 0x1u
#define TNV_CC_SHN_SHIFT 14
#define TNV_CC_SHN_MASK 0x3u
#define TNV_CC_SHN_NONE 0x0u
#define TNV_CC_SHN_NORMAL 0x1u
#define TNV_CC_SHN_ABRUPT 0x2u
#define TNV_CC_IOSQES_SHIFT 16
#define TNV_CC_IOSQES_MASK 0xFu
#define TNV_CC_IOCQES_SHIFT 20
#define TNV_CC_IOCQES_MASK 0xFu
#define TNV_CC_IOSQES_REQUIRED 6u
#define TNV_CC_IOCQES_REQUIRED 4u
#define TNV_CC_FIELD(value, name) \
  (((uint32_t)(value) & TNV_CC_##name##_MASK) << TNV_CC_##name##_SHIFT)

/* CSTS */
#define TNV_CSTS_RDY_SHIFT 0
#define TNV_CSTS_RDY_MASK 0x1u
#define TNV_CSTS_CFS_SHIFT 1
#define TNV_CSTS_CFS_MASK 0x1u
#define TNV_CSTS_SHST_SHIFT 2
#define TNV_CSTS_SHST_MASK 0x3u
#define TNV_CSTS_SHST_NORMAL 0x0u
#define TNV_CSTS_SHST_PROCESSING 0x1u
#define TNV_CSTS_SHST_COMPLETE 0x2u
#define TNV_CSTS_FIELD(csts, name) \
  (((uint32_t)(csts) >> TNV_CSTS_##name##_SHIFT) & TNV_CSTS_##name##_MASK)

/* AQA, sizes are zero based */
#define TNV_AQA_ASQS_SHIFT 0
#define TNV_AQA_ASQS_MASK 0xFFFu
#define TNV_AQA_ACQS_SHIFT 16
#define TNV_AQA_ACQS_MASK 0xFFFu
#define TNV_AQA(sq_entries, cq_entries)                               \
  (((((uint32_t)(sq_entries) - 1u) & TNV_AQA_ASQS_MASK)               \
    << TNV_AQA_ASQS_SHIFT) |                                          \
   ((((uint32_t)(cq_entries) - 1u) & TNV_AQA_ACQS_MASK)               \
    << TNV_AQA_ACQS_SHIFT))

/* ASQ and ACQ bases are 4 KiB aligned */
#define TNV_AQ_BASE_MASK 0xFFFFFFFFFFFFF000ull

/* Queue limits */
#define TNV_QUEUE_ENTRIES_MAX 65536u
#define TNV_PAGE_SIZE 4096u
#define TNV_MDTS_BYTES 262144u
#define TNV_AERL 3u

/* Submission queue entry, little endian as in host memory */
struct tnv_sqe {
  uint8_t opc;
  uint8_t flags;
  uint16_t cid;
  uint32_t nsid;
  uint32_t cdw2;
  uint32_t cdw3;
  uint64_t mptr;
  uint64_t prp1;
  uint64_t prp2;
  uint32_t cdw10;
  uint32_t cdw11;
  uint32_t cdw12;
  uint32_t cdw13;
  uint32_t cdw14;
  uint32_t cdw15;
};

_Static_assert(sizeof(struct tnv_sqe) == 64, "SQE is 64 bytes");

#define TNV_SQE_FUSE_SHIFT 0
#define TNV_SQE_FUSE_MASK 0x3u
#define TNV_SQE_FUSE_NONE 0x0u
#define TNV_SQE_FUSE_FIRST 0x1u
#define TNV_SQE_FUSE_SECOND 0x2u
#define TNV_SQE_PSDT_SHIFT 6
#define TNV_SQE_PSDT_MASK 0x3u
#define TNV_SQE_PSDT_PRP 0x0u
#define TNV_SQE_NSID_ALL 0xFFFFFFFFu

/* Completion queue entry */
struct tnv_cqe {
  uint32_t dw0;
  uint32_t dw1;
  uint16_t sqhd;
  uint16_t sqid;
  uint16_t cid;
  uint16_t status;
};

_Static_assert(sizeof(struct tnv_cqe) == 16, "CQE is 16 bytes");

/* Bits of tnv_cqe.status: phase in bit 0, status field above it */
#define TNV_CQE_PHASE_MASK 0x0001u
#define TNV_CQE_SC_SHIFT 1
#define TNV_CQE_SC_MASK 0xFFu
#define TNV_CQE_SCT_SHIFT 9
#define TNV_CQE_SCT_MASK 0x7u
#define TNV_CQE_CRD_SHIFT 12
#define TNV_CQE_CRD_MASK 0x3u
#define TNV_CQE_MORE_SHIFT 14
#define TNV_CQE_MORE_MASK 0x1u
#define TNV_CQE_DNR_SHIFT 15
#define TNV_CQE_DNR_MASK 0x1u
#define TNV_CQE_FIELD(status, name) \
  (((uint16_t)(status) >> TNV_CQE_##name##_SHIFT) & TNV_CQE_##name##_MASK)
#define TNV_CQE_CID_NONE 0xFFFFu

/* Status code types */
#define TNV_SCT_GENERIC 0x0u
#define TNV_SCT_CMD_SPECIFIC 0x1u
#define TNV_SCT_MEDIA 0x2u

/* Generic command status */
#define TNV_SC_SUCCESS 0x00u
#define TNV_SC_INVALID_OPCODE 0x01u
#define TNV_SC_INVALID_FIELD 0x02u
#define TNV_SC_CMD_ID_CONFLICT 0x03u
#define TNV_SC_DATA_XFER_ERROR 0x04u
#define TNV_SC_POWER_LOSS 0x05u
#define TNV_SC_INTERNAL_ERROR 0x06u
#define TNV_SC_ABORT_REQUESTED 0x07u
#define TNV_SC_ABORT_SQ_DELETED 0x08u
#define TNV_SC_ABORT_FAILED_FUSED 0x09u
#define TNV_SC_ABORT_MISSING_FUSED 0x0Au
#define TNV_SC_INVALID_NAMESPACE 0x0Bu
#define TNV_SC_CMD_SEQ_ERROR 0x0Cu
#define TNV_SC_INVALID_SGL_LAST_SEG 0x0Du
#define TNV_SC_INVALID_SGL_COUNT 0x0Eu
#define TNV_SC_INVALID_SGL_DATA_LEN 0x0Fu
#define TNV_SC_INVALID_SGL_META_LEN 0x10u
#define TNV_SC_INVALID_SGL_TYPE 0x11u
#define TNV_SC_INVALID_PRP_OFFSET 0x13u
#define TNV_SC_SGL_OFFSET_INVALID 0x16u
#define TNV_SC_LBA_OUT_OF_RANGE 0x80u
#define TNV_SC_CAPACITY_EXCEEDED 0x81u
#define TNV_SC_NS_NOT_READY 0x82u

/* Command specific status */
#define TNV_SC_CQ_INVALID 0x00u
#define TNV_SC_INVALID_QUEUE_ID 0x01u
#define TNV_SC_INVALID_QUEUE_SIZE 0x02u
#define TNV_SC_ABORT_LIMIT_EXCEEDED 0x03u
#define TNV_SC_AER_LIMIT_EXCEEDED 0x05u
#define TNV_SC_INVALID_INT_VECTOR 0x08u
#define TNV_SC_INVALID_QUEUE_DELETION 0x0Cu
#define TNV_SC_FEATURE_NOT_SAVEABLE 0x0Du

/* Media and data integrity status */
#define TNV_SC_GUARD_CHECK 0x82u
#define TNV_SC_APP_TAG_CHECK 0x83u
#define TNV_SC_REF_TAG_CHECK 0x84u
#define TNV_SC_COMPARE_FAILURE 0x85u

/* NVM command set opcodes */
#define TNV_OPC_FLUSH 0x00u
#define TNV_OPC_WRITE 0x01u
#define TNV_OPC_READ 0x02u
#define TNV_OPC_COMPARE 0x05u
#define TNV_OPC_WRITE_ZEROES 0x08u
#define TNV_OPC_DSM 0x09u

/* Admin opcodes executed by the block */
#define TNV_ADM_DELETE_IO_SQ 0x00u
#define TNV_ADM_CREATE_IO_SQ 0x01u
#define TNV_ADM_DELETE_IO_CQ 0x04u
#define TNV_ADM_CREATE_IO_CQ 0x05u
#define TNV_ADM_ABORT 0x08u
#define TNV_ADM_SET_FEATURES 0x09u
#define TNV_ADM_GET_FEATURES 0x0Au
#define TNV_ADM_ASYNC_EVENT_REQ 0x0Cu

/* Feature identifiers executed by the block */
#define TNV_FID_ARBITRATION 0x01u
#define TNV_FID_NUM_QUEUES 0x07u
#define TNV_FID_INT_COALESCING 0x08u
#define TNV_FID_INT_VECTOR_CONFIG 0x09u
#define TNV_FID_ASYNC_EVENT_CONFIG 0x0Bu

/* Asynchronous event completion DW0 */
#define TNV_AER_TYPE_SHIFT 0
#define TNV_AER_TYPE_MASK 0x7u
#define TNV_AER_INFO_SHIFT 8
#define TNV_AER_INFO_MASK 0xFFu
#define TNV_AER_LOG_PAGE_SHIFT 16
#define TNV_AER_LOG_PAGE_MASK 0xFFu
#define TNV_AER_TYPE_ERROR 0x0u
#define TNV_AER_INFO_INVALID_DOORBELL 0x00u
#define TNV_AER_INFO_INVALID_DOORBELL_VALUE 0x01u
#define TNV_LOG_PAGE_ERROR 0x01u

#endif /* TNV_REGS_H */
