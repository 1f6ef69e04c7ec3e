/* Maribo-NVMe register and record definitions */

#ifndef MBO_NVME_REGS_H
#define MBO_NVME_REGS_H

#include <stdint.h>

/* BAR0 layout, one copy per function */
#define MBO_BAR0_SIZE            0x4000u
#define MBO_REG_CAP_LO           0x0000u
#define MBO_REG_CAP_HI           0x0004u
#define MBO_REG_VS               0x0008u
#define MBO_REG_INTMS            0x000Cu
#define MBO_REG_INTMC            0x0010u
#define MBO_REG_CC               0x0014u
#define MBO_REG_CSTS             0x001Cu
#define MBO_REG_NSSR             0x0020u
#define MBO_REG_AQA              0x0024u
#define MBO_REG_ASQ_LO           0x0028u
#define MBO_REG_ASQ_HI           0x002Cu
#define MBO_REG_ACQ_LO           0x0030u
#define MBO_REG_ACQ_HI           0x0034u
#define MBO_REG_DOORBELL_BASE    0x1000u
#define MBO_REG_MSIX_TABLE_BASE  0x2000u
#define MBO_REG_MSIX_PBA_BASE    0x3000u

/* Doorbells with CAP.DSTRD = 0 */
#define MBO_SQ_TAIL_DB(qid)      (MBO_REG_DOORBELL_BASE + 8u * (uint32_t)(qid))
#define MBO_CQ_HEAD_DB(qid)      (MBO_REG_DOORBELL_BASE + 8u * (uint32_t)(qid) + 4u)

/* MSI-X table entry of a vector */
#define MBO_MSIX_ADDR_LO(vec)    (MBO_REG_MSIX_TABLE_BASE + 16u * (uint32_t)(vec))
#define MBO_MSIX_ADDR_HI(vec)    (MBO_MSIX_ADDR_LO(vec) + 4u)
#define MBO_MSIX_DATA(vec)       (MBO_MSIX_ADDR_LO(vec) + 8u)
#define MBO_MSIX_CTRL(vec)       (MBO_MSIX_ADDR_LO(vec) + 12u)
#define MBO_MSIX_CTRL_MASK       0x1u
#define MBO_MSIX_PBA(vec)        (MBO_REG_MSIX_PBA_BASE + 4u * ((uint32_t)(vec) / 32u))

/* CAP fields */
#define MBO_CAP_MQES             0xFFFFu
#define MBO_CAP_CQR              (1u << 16)
#define MBO_CAP_AMS_WRR          (1u << 17)
#define MBO_CAP_TO_SHIFT         24
#define MBO_CAP_TO               30u
#define MBO_CAP_HI_CSS_NVM       (1u << 5)
#define MBO_CAP_HI_MPSMIN_SHIFT  16
#define MBO_CAP_HI_MPSMAX_SHIFT  20
#define MBO_CAP_MPSMAX           4u

/* VS */
#define MBO_VS_VALUE             0x00010400u

/* CC fields */
#define MBO_CC_EN                (1u << 0)
#define MBO_CC_CSS_SHIFT         4
#define MBO_CC_MPS_SHIFT         7
#define MBO_CC_MPS_MASK          (0xFu << MBO_CC_MPS_SHIFT)
#define MBO_CC_AMS_SHIFT         11
#define MBO_CC_AMS_MASK          (0x7u << MBO_CC_AMS_SHIFT)
#define MBO_CC_SHN_SHIFT         14
#define MBO_CC_SHN_MASK          (0x3u << MBO_CC_SHN_SHIFT)
#define MBO_CC_IOSQES_SHIFT      16
#define MBO_CC_IOCQES_SHIFT      20

/* CSTS fields */
#define MBO_CSTS_RDY             (1u << 0)
#define MBO_CSTS_CFS             (1u << 1)
#define MBO_CSTS_SHST_SHIFT      2
#define MBO_CSTS_SHST_MASK       (0x3u << MBO_CSTS_SHST_SHIFT)
#define MBO_CSTS_SHST_BUSY       (1u << MBO_CSTS_SHST_SHIFT)
#define MBO_CSTS_SHST_DONE       (2u << MBO_CSTS_SHST_SHIFT)

/* AQA fields */
#define MBO_AQA_ASQS_MASK        0x00000FFFu
#define MBO_AQA_ACQS_SHIFT       16
#define MBO_AQA_ACQS_MASK        (0xFFFu << MBO_AQA_ACQS_SHIFT)

/* Error and event record codes */
enum mbo_err_code {
  MBO_ERR_NONE            = 0x00,
  MBO_ERR_DB_RANGE        = 0x01,
  MBO_ERR_DB_DELETED      = 0x02,
  MBO_ERR_DB_VALUE        = 0x03,
  MBO_ERR_DB_SQ_OVERRUN   = 0x04,
  MBO_ERR_DB_CQ_OVERRUN   = 0x05,
  MBO_ERR_BAR_ACCESS      = 0x06,
  MBO_ERR_FETCH_READ      = 0x10,
  MBO_ERR_ENTRY_DISCARDED = 0x11,
  MBO_ERR_CMD_OPCODE      = 0x20,
  MBO_ERR_CMD_FIELD       = 0x21,
  MBO_ERR_CMD_NAMESPACE   = 0x22,
  MBO_ERR_CMD_PRP_OFFSET  = 0x23,
  MBO_ERR_CMD_LENGTH      = 0x24,
  MBO_ERR_CMD_SQ_DELETING = 0x25,
  MBO_ERR_LIST_READ       = 0x30,
  MBO_ERR_LIST_ENTRY      = 0x31,
  MBO_ERR_DATA_READ       = 0x32,
  MBO_ERR_DATA_WRITE      = 0x33,
  MBO_ERR_D2H_CLOSED      = 0x34,
  MBO_ERR_D2H_EXCESS      = 0x35,
  MBO_ERR_CPL_TAG         = 0x40,
  MBO_ERR_CPL_STALE       = 0x41,
  MBO_ERR_CQE_WRITE       = 0x42,
  MBO_ERR_MSIX_WRITE      = 0x43,
  MBO_ERR_CPL_CQ_ABSENT   = 0x44,
  MBO_ERR_BME_BLOCKED     = 0x50,
  MBO_EVT_ENABLED         = 0x60,
  MBO_EVT_ENABLE_FAILED   = 0x61,
  MBO_EVT_DISABLED        = 0x62,
  MBO_EVT_SHUTDOWN_DONE   = 0x63,
  MBO_EVT_SHUTDOWN_REQ    = 0x64,
  MBO_EVT_FLR_DONE        = 0x65
};

/* Error record fields, from the least significant bit of the 65-bit record */
#define MBO_REC_TAG_VALID_LSB    0
#define MBO_REC_INFO_LSB         1
#define MBO_REC_TAG_LSB          33
#define MBO_REC_QID_LSB          44
#define MBO_REC_FN_LSB           52
#define MBO_REC_CODE_LSB         57

/* Firmware control operations */
enum mbo_fwc_op {
  MBO_FWC_NOP           = 0,
  MBO_FWC_CREATE_CQ     = 1,
  MBO_FWC_CREATE_SQ     = 2,
  MBO_FWC_DELETE_SQ     = 3,
  MBO_FWC_DELETE_CQ     = 4,
  MBO_FWC_SET_OPCODE    = 5,
  MBO_FWC_SET_NAMESPACE = 6,
  MBO_FWC_SET_ARB       = 7,
  MBO_FWC_SET_FN_ARB    = 8,
  MBO_FWC_SET_COALESCE  = 9,
  MBO_FWC_SET_TICK      = 10,
  MBO_FWC_READ_STATUS   = 11,
  MBO_FWC_SHUTDOWN_ACK  = 12
};

/* Firmware control response status */
enum mbo_fwc_status {
  MBO_FWS_OK           = 0,
  MBO_FWS_BAD_QID      = 1,
  MBO_FWS_QUEUE_EXISTS = 2,
  MBO_FWS_QUEUE_ABSENT = 3,
  MBO_FWS_CQ_ABSENT    = 4,
  MBO_FWS_BAD_SIZE     = 5,
  MBO_FWS_BAD_VECTOR   = 6,
  MBO_FWS_BAD_PARAM    = 7,
  MBO_FWS_NOT_READY    = 8,
  MBO_FWS_BAD_OP       = 9
};

/* Create flags */
#define MBO_FWC_FLAG_PC          (1u << 0)
#define MBO_FWC_FLAG_IEN         (1u << 1)
#define MBO_FWC_FLAG_CLASS_SHIFT 2

/* FWC_SET_COALESCE selects a vector's CD bit with this aux bit, else the function's THR and TIME */
#define MBO_FWC_COALESCE_VECTOR  (1u << 15)
#define MBO_COALESCE_THR_SHIFT   0
#define MBO_COALESCE_TIME_SHIFT  8
#define MBO_COALESCE_CD          (1u << 16)

/* FWC_SET_ARB and FWC_SET_FN_ARB data fields */
#define MBO_ARB_AB_SHIFT         0
#define MBO_ARB_LPW_SHIFT        8
#define MBO_ARB_MPW_SHIFT        16
#define MBO_ARB_HPW_SHIFT        24
#define MBO_FN_ARB_WEIGHT_SHIFT  0
#define MBO_FN_ARB_LIMIT_SHIFT   16

/* Reset value of FWC_SET_TICK, 100 us at 575 MHz */
#define MBO_TICK_RESET           57500u

/* Opcode table entry */
#define MBO_OPC_SUPPORTED        (1u << 0)
#define MBO_OPC_DIR_SHIFT        1
#define MBO_OPC_DIR_NONE         0u
#define MBO_OPC_DIR_H2D          1u
#define MBO_OPC_DIR_D2H          2u
#define MBO_OPC_LEN_SHIFT        3
#define MBO_OPC_LEN_NONE         0u
#define MBO_OPC_LEN_BLOCKS       1u
#define MBO_OPC_LEN_FIXED        2u
#define MBO_OPC_LEN_DWORDS       3u
#define MBO_OPC_FIXED_SHIFT      5

/* Namespace table entry */
#define MBO_NS_VALID             (1u << 0)
#define MBO_NS_LBADS_SHIFT       1

/* Status values substituted for success on a data error */
#define MBO_STATUS_DATA_XFER_ERROR    0x0004u
#define MBO_STATUS_PRP_OFFSET_INVALID 0x0013u

#endif
