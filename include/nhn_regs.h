/* Naturalist-HN register map */

#ifndef NHN_REGS_H
#define NHN_REGS_H

/* Register offsets from the APB base */
#define NHN_ID_OFFSET                 0x000u
#define NHN_VERSION_OFFSET            0x004u
#define NHN_STATUS_OFFSET             0x008u
#define NHN_CTRL_OFFSET               0x00Cu
#define NHN_SNP_TIMEOUT_OFFSET        0x010u
#define NHN_SCRUB_INTERVAL_OFFSET     0x014u
#define NHN_MD_BASE_LO_OFFSET         0x018u
#define NHN_MD_BASE_HI_OFFSET         0x01Cu
#define NHN_TREE_KEYID_OFFSET         0x020u
#define NHN_ERR_OVERFLOW_OFFSET       0x028u
#define NHN_CE_COUNT_OFFSET           0x02Cu
#define NHN_IRQ_ENABLE_OFFSET         0x030u
#define NHN_IRQ_STATUS_OFFSET         0x034u
#define NHN_FLUSH_TIMEOUT_OFFSET      0x038u
#define NHN_FENCED_OFFSET             0x03Cu
#define NHN_KEYID_LOCK_LO_OFFSET      0x040u
#define NHN_KEYID_LOCK_HI_OFFSET      0x044u
#define NHN_REGION_LOCK_LO_OFFSET     0x048u
#define NHN_REGION_LOCK_HI_OFFSET     0x04Cu
#define NHN_KEYID_POLICY_LO_OFFSET    0x050u
#define NHN_KEYID_POLICY_HI_OFFSET    0x054u
#define NHN_REGION_INIT_OFFSET        0x058u
#define NHN_MD_CMD_OFFSET             0x05Cu
#define NHN_REGION_INIT_LO_OFFSET     0x110u
#define NHN_REGION_INIT_HI_OFFSET     0x114u
#define NHN_EVT_CLEAR_OFFSET          0x5FCu

/* Region mode words, read-only, w = 0 to 3, region 16w + i at bits [2i+1:2i] */
#define NHN_REGION_MODE_COUNT         4u
#define NHN_REGION_MODE_OFFSET(w)     (0x100u + 4u * (unsigned)(w))
#define NHN_REGION_MODE_SHIFT(i)      (2u * (unsigned)(i))
#define NHN_REGION_MODE_MASK(i)       (0x3u << NHN_REGION_MODE_SHIFT(i))
#define NHN_REGION_MODE_WORD(region)  ((unsigned)(region) / 16u)
#define NHN_REGION_MODE_FIELD(region) ((unsigned)(region) % 16u)

/* Region epochs, r = 0 to 63 */
#define NHN_EPOCH_COUNT               64u
#define NHN_EPOCH_OFFSET(r)           (0x200u + 4u * (unsigned)(r))

/* Root counters, n = 0 to 7: bits 31 to 0 in ROOT_LO, bits 55 to 32 in ROOT_HI */
#define NHN_ROOT_COUNT                8u
#define NHN_ROOT_LO_OFFSET(n)         (0x300u + 8u * (unsigned)(n))
#define NHN_ROOT_HI_OFFSET(n)         (0x304u + 8u * (unsigned)(n))

/* Error records, n = 0 to 15 */
#define NHN_ERR_RECORD_COUNT          16u
#define NHN_ERR_INFO_OFFSET(n)        (0x400u + 16u * (unsigned)(n))
#define NHN_ERR_ADDR_LO_OFFSET(n)     (0x404u + 16u * (unsigned)(n))
#define NHN_ERR_ADDR_HI_OFFSET(n)     (0x408u + 16u * (unsigned)(n))
#define NHN_ERR_COUNT_OFFSET(n)       (0x40Cu + 16u * (unsigned)(n))

/* Event counters, e = 0 to 28, any write clears one */
#define NHN_EVT_COUNT                 29u
#define NHN_EVT_OFFSET(e)             (0x500u + 4u * (unsigned)(e))

/* Reset values */
#define NHN_ID_RESET                  0x4E484E01u
#define NHN_VERSION_RESET             0x00010000u
#define NHN_STATUS_RESET              0x00000000u
#define NHN_CTRL_RESET                0x00000001u
#define NHN_SNP_TIMEOUT_RESET         0x00001000u
#define NHN_SCRUB_INTERVAL_RESET      0x00000400u
#define NHN_MD_BASE_LO_RESET          0x00000000u
#define NHN_MD_BASE_HI_RESET          0x00000010u
#define NHN_TREE_KEYID_RESET          0x00000000u
#define NHN_ERR_OVERFLOW_RESET        0x00000000u
#define NHN_CE_COUNT_RESET            0x00000000u
#define NHN_IRQ_ENABLE_RESET          0x00000000u
#define NHN_IRQ_STATUS_RESET          0x00000000u
#define NHN_FLUSH_TIMEOUT_RESET       0x00100000u
#define NHN_FENCED_RESET              0x00000000u
#define NHN_KEYID_LOCK_RESET          0x00000000u
#define NHN_REGION_LOCK_RESET         0x00000000u
#define NHN_KEYID_POLICY_RESET        0x00000000u
#define NHN_REGION_MODE_RESET         0x00000000u
#define NHN_REGION_INIT_RESET         0x00000000u
#define NHN_MD_CMD_RESET              0x00000000u
#define NHN_EPOCH_RESET               0x00000000u
#define NHN_ROOT_RESET                0x00000000u
#define NHN_ERR_INFO_RESET            0x00000000u
#define NHN_ERR_ADDR_LO_RESET         0x00000000u
#define NHN_ERR_ADDR_HI_RESET         0x00000000u
#define NHN_ERR_COUNT_RESET           0x00000000u
#define NHN_EVT_RESET                 0x00000000u
#define NHN_EVT_CLEAR_RESET           0x00000000u

/* VERSION */
#define NHN_VERSION_MAJOR_SHIFT       16u
#define NHN_VERSION_MAJOR_MASK        0xFFFF0000u
#define NHN_VERSION_MINOR_SHIFT       0u
#define NHN_VERSION_MINOR_MASK        0x0000FFFFu

/* STATUS */
#define NHN_STATUS_INIT_DONE_SHIFT    0u
#define NHN_STATUS_INIT_DONE_MASK     0x00000001u
#define NHN_STATUS_IDLE_SHIFT         1u
#define NHN_STATUS_IDLE_MASK          0x00000002u
#define NHN_STATUS_IRQ_SHIFT          2u
#define NHN_STATUS_IRQ_MASK           0x00000004u
#define NHN_STATUS_INIT_BUSY_SHIFT    3u
#define NHN_STATUS_INIT_BUSY_MASK     0x00000008u
#define NHN_STATUS_MD_CMD_BUSY_SHIFT  4u
#define NHN_STATUS_MD_CMD_BUSY_MASK   0x00000010u

/* CTRL */
#define NHN_CTRL_SCRUB_EN_SHIFT       0u
#define NHN_CTRL_SCRUB_EN_MASK        0x00000001u

/* REGION_INIT: writing 1 to START initializes REGION in MODE unless an
   initialization is running; START reads 1 while one runs */
#define NHN_REGION_INIT_REGION_SHIFT  0u
#define NHN_REGION_INIT_REGION_MASK   0x0000003Fu
#define NHN_REGION_INIT_MODE_SHIFT    8u
#define NHN_REGION_INIT_MODE_MASK     0x00000300u
#define NHN_REGION_INIT_START_SHIFT   31u
#define NHN_REGION_INIT_START_MASK    0x80000000u

/* MD_CMD: writing 1 to CLEAN_INV writes back and invalidates the metadata
   cache unless that is running; CLEAN_INV reads 1 while it runs */
#define NHN_MD_CMD_CLEAN_INV_SHIFT    0u
#define NHN_MD_CMD_CLEAN_INV_MASK     0x00000001u

/* EPOCH_r and ROOT_HI_n fields */
#define NHN_EPOCH_MASK                0x0000FFFFu
#define NHN_ROOT_LO_MASK              0xFFFFFFFFu
#define NHN_ROOT_HI_MASK              0x00FFFFFFu

/* SNP_TIMEOUT, cycles, 0 disables the timeout */
#define NHN_SNP_TIMEOUT_SHIFT         0u
#define NHN_SNP_TIMEOUT_MASK          0x0000FFFFu

/* FLUSH_TIMEOUT, cycles from SnpFlushAll to FlushDone, 0 disables the timeout */
#define NHN_FLUSH_TIMEOUT_SHIFT       0u
#define NHN_FLUSH_TIMEOUT_MASK        0x00FFFFFFu

/* FENCED, read-only, bit c for core c, cleared only by reset */
#define NHN_FENCED_MASK               0x0000000Fu
#define NHN_FENCED_BIT(core)          (1u << (unsigned)(core))

/* SCRUB_INTERVAL, cycles between scrubbed sets, 0 stops the scrubber */
#define NHN_SCRUB_INTERVAL_SHIFT      0u
#define NHN_SCRUB_INTERVAL_MASK       0x00FFFFFFu

/* MD_BASE_LO holds address bits 31 to 6 in place, MD_BASE_HI bits 39 to 32 */
#define NHN_MD_BASE_LO_SHIFT          6u
#define NHN_MD_BASE_LO_MASK           0xFFFFFFC0u
#define NHN_MD_BASE_HI_SHIFT          0u
#define NHN_MD_BASE_HI_MASK           0x000000FFu

/* TREE_KEYID */
#define NHN_TREE_KEYID_SHIFT          0u
#define NHN_TREE_KEYID_MASK           0x0000003Fu

/* ERR_OVERFLOW and CE_COUNT, saturating, any write clears */
#define NHN_ERR_OVERFLOW_SHIFT        0u
#define NHN_ERR_OVERFLOW_MASK         0x0000FFFFu
#define NHN_CE_COUNT_SHIFT            0u
#define NHN_CE_COUNT_MASK             0x0000FFFFu

/* IRQ_ENABLE and IRQ_STATUS, one bit per error class */
#define NHN_IRQ_CLASS_MASK            0x0000FFFFu
#define NHN_IRQ_CLASS_BIT(cls)        (1u << (unsigned)(cls))

/* Key ID and region bit vectors, 32 per word, writing 1 to KEYID_LOCK unlocks */
#define NHN_LOCK_WORD(id)             ((unsigned)(id) / 32u)
#define NHN_LOCK_BIT(id)              (1u << ((unsigned)(id) % 32u))

/* ERR_INFO_n, writing 1 to VALID clears the record */
#define NHN_ERR_INFO_VALID_SHIFT      0u
#define NHN_ERR_INFO_VALID_MASK       0x00000001u
#define NHN_ERR_INFO_CLASS_SHIFT      4u
#define NHN_ERR_INFO_CLASS_MASK       0x000000F0u
#define NHN_ERR_INFO_PORT_SHIFT       8u
#define NHN_ERR_INFO_PORT_MASK        0x00000700u
#define NHN_ERR_INFO_KEYID_SHIFT      16u
#define NHN_ERR_INFO_KEYID_MASK       0x003F0000u

/* ERR_ADDR_LO_n holds physical address bits 31 to 6 in place, ERR_ADDR_HI_n bits 35 to 32 */
#define NHN_ERR_ADDR_LO_SHIFT         6u
#define NHN_ERR_ADDR_LO_MASK          0xFFFFFFC0u
#define NHN_ERR_ADDR_HI_SHIFT         0u
#define NHN_ERR_ADDR_HI_MASK          0x0000000Fu

/* ERR_COUNT_n, saturating */
#define NHN_ERR_COUNT_SHIFT           0u
#define NHN_ERR_COUNT_MASK            0x0000FFFFu

/* EVT_CLEAR: writing 1 to ALL clears every event counter, reads 0 */
#define NHN_EVT_CLEAR_ALL_SHIFT       0u
#define NHN_EVT_CLEAR_ALL_MASK        0x00000001u

/* Event numbers, the counter of event e is at NHN_EVT_OFFSET(e), p = 0 to 5 */
#define NHN_EVT_REQ_ACCEPTED(p)       (0u + (unsigned)(p))
#define NHN_EVT_RETRY(p)              (6u + (unsigned)(p))
#define NHN_EVT_CREDIT_GRANT          12u
#define NHN_EVT_SNOOP                 13u
#define NHN_EVT_FORWARD               14u
#define NHN_EVT_MEM_READ              15u
#define NHN_EVT_MEM_WRITE             16u
#define NHN_EVT_MD_READ               17u
#define NHN_EVT_MD_WRITE              18u
#define NHN_EVT_MD_HIT                19u
#define NHN_EVT_MD_MISS               20u
#define NHN_EVT_MD_WRITEBACK          21u
#define NHN_EVT_WALK                  22u
#define NHN_EVT_CTR_INCR              23u
#define NHN_EVT_REENCRYPT             24u
#define NHN_EVT_DATA_MAC_FAIL         25u
#define NHN_EVT_TREE_MAC_FAIL         26u
#define NHN_EVT_POISON                27u
#define NHN_EVT_RECOVERY              28u

/* Region modes */
#define NHN_MODE_PLAINTEXT            0u
#define NHN_MODE_ENCRYPT              1u
#define NHN_MODE_INTEGRITY            2u

/* Error classes */
#define NHN_ERR_CORRECTABLE           1u
#define NHN_ERR_SF_UNCORRECTABLE      2u
#define NHN_ERR_MD_UNCORRECTABLE      3u
#define NHN_ERR_DATA_MAC              4u
#define NHN_ERR_TREE_MAC              5u
#define NHN_ERR_OWNERSHIP             6u
#define NHN_ERR_MEM_READ              7u
#define NHN_ERR_MEM_WRITE             8u
#define NHN_ERR_SNP_TIMEOUT           9u
#define NHN_ERR_PROTOCOL              10u
#define NHN_ERR_INIT_REFUSED          11u

#endif /* NHN_REGS_H */
