/* Perugia-GNN registers and memory formats */

#ifndef PGN_REGS_H
#define PGN_REGS_H

#include <stdint.h>

/* Identification */
#define PGN_REG_ID                 0x0000u
#define PGN_REG_VERSION            0x0004u
#define PGN_REG_CONFIG             0x0008u
#define PGN_ID_VALUE               0x50474E31u
#define PGN_VERSION_VALUE          0x00010000u

/* Control and status */
#define PGN_REG_CTRL               0x0010u
#define PGN_REG_STATUS             0x0014u
#define PGN_REG_GENERATION         0x0018u
#define PGN_REG_EPOCH              0x001Cu
#define PGN_CTRL_ENABLE            (1u << 0)
#define PGN_STATUS_BUSY            (1u << 0)
#define PGN_STATUS_RING0_PENDING   (1u << 1)
#define PGN_STATUS_RING1_PENDING   (1u << 2)

/* Submission rings */
#define PGN_REG_RING0_BASE_LO      0x0020u
#define PGN_REG_RING0_BASE_HI      0x0024u
#define PGN_REG_RING0_SIZE         0x0028u
#define PGN_REG_RING0_HEAD         0x002Cu
#define PGN_REG_RING0_TAIL         0x0030u
#define PGN_REG_RING1_BASE_LO      0x0040u
#define PGN_REG_RING1_BASE_HI      0x0044u
#define PGN_REG_RING1_SIZE         0x0048u
#define PGN_REG_RING1_HEAD         0x004Cu
#define PGN_REG_RING1_TAIL         0x0050u

/* Completion ring */
#define PGN_REG_CQ_BASE_LO         0x0060u
#define PGN_REG_CQ_BASE_HI         0x0064u
#define PGN_REG_CQ_SIZE            0x0068u
#define PGN_REG_CQ_PROD            0x006Cu
#define PGN_REG_CQ_CONS            0x0070u

/* Interrupt */
#define PGN_REG_IRQ_STATUS         0x0080u
#define PGN_REG_IRQ_MASK           0x0084u
#define PGN_REG_IRQ_COAL_COUNT     0x0088u
#define PGN_REG_IRQ_COAL_TIMER     0x008Cu
#define PGN_IRQ_COMPLETION         (1u << 0)
#define PGN_IRQ_ERROR              (1u << 1)

/* Watchdog */
#define PGN_REG_WDOG_MEM_TERM      0x0090u
#define PGN_WDOG_MEM_TERM_RESET    40960u

/* Layer barrier */
#define PGN_REG_BARRIER_LEAD       0x0094u
#define PGN_BARRIER_LEAD_MASK      0xFu
#define PGN_BARRIER_LEAD_RESET     2u

/* Error log */
#define PGN_REG_ERRLOG_COUNT       0x00A0u
#define PGN_REG_ERRLOG_OVERFLOW    0x00A4u
#define PGN_REG_ERRLOG_POP         0x00A8u
#define PGN_REG_ERRLOG_JOB         0x00B0u
#define PGN_REG_ERRLOG_GRAPH       0x00B4u
#define PGN_REG_ERRLOG_CODE        0x00B8u
#define PGN_REG_ERRLOG_DETAIL      0x00BCu

/* Performance counters */
#define PGN_REG_PERF_CTRL          0x00FCu
#define PGN_REG_PERF_BASE          0x0100u
#define PGN_REG_PERF_LO(i)         (PGN_REG_PERF_BASE + 8u * (i))
#define PGN_REG_PERF_HI(i)         (PGN_REG_PERF_BASE + 8u * (i) + 4u)
#define PGN_PERF_CYCLES            0u
#define PGN_PERF_BUSY              1u
#define PGN_PERF_MAC_ACTIVE        2u
#define PGN_PERF_BARRIER_IDLE      3u
#define PGN_PERF_CACHE_LOOKUPS     4u
#define PGN_PERF_CACHE_HITS        5u
#define PGN_PERF_CACHE_MISSES      6u
#define PGN_PERF_CACHE_MERGES      7u
#define PGN_PERF_GRAPHS            8u
#define PGN_PERF_JOBS              9u
#define PGN_PERF_READ_BEATS        10u
#define PGN_PERF_WRITE_BEATS       11u
#define PGN_PERF_LAYER_BUSY        12u
#define PGN_PERF_CONV_BUSY         13u
#define PGN_PERF_CONV_MAC          14u
#define PGN_PERF_COUNTERS          15u

/* Error codes */
#define PGN_ERR_NONE               0x00u
#define PGN_ERR_NODE_COUNT         0x01u
#define PGN_ERR_EDGE_COUNT         0x02u
#define PGN_ERR_SLOT_COUNT         0x03u
#define PGN_ERR_GRAPH_ALIGN        0x04u
#define PGN_ERR_OUTPUT_SIZE        0x05u
#define PGN_ERR_DESC_BUS           0x06u
#define PGN_ERR_ROWPTR_START       0x10u
#define PGN_ERR_ROWPTR_ORDER       0x11u
#define PGN_ERR_ROWPTR_END         0x12u
#define PGN_ERR_COL_RANGE          0x13u
#define PGN_ERR_COL_ORDER          0x14u
#define PGN_ERR_NODE_CODE          0x15u
#define PGN_ERR_EDGE_CODE          0x16u
#define PGN_ERR_SLOT_OVERFLOW      0x17u
#define PGN_ERR_LOAD_SLVERR        0x20u
#define PGN_ERR_LOAD_DECERR        0x21u
#define PGN_ERR_WRITE_SLVERR       0x22u
#define PGN_ERR_WRITE_DECERR       0x23u
#define PGN_ERR_FILL_SLVERR        0x24u
#define PGN_ERR_FILL_DECERR        0x25u
#define PGN_ERR_WEIGHT_BUS         0x26u
#define PGN_ERR_WATCHDOG           0x30u
#define PGN_ERR_JOB_BUS            0x40u
#define PGN_ERR_PROGRAM_BUS        0x41u
#define PGN_ERR_PROGRAM_FORMAT     0x42u
#define PGN_ERR_FOOTPRINT          0x43u
#define PGN_ERR_WIDTH              0x44u
#define PGN_ERR_JOB_ALIGN          0x45u
#define PGN_ERR_TABLE_CONFIG       0x46u
#define PGN_ERR_IMAGE_SIZE         0x47u
#define PGN_ERR_TABLE_BUS          0x48u

/* Memory formats */
#define PGN_STATUS_VALID           0x53544154u
#define PGN_COMPLETION_VALID       0x434F4D50u
#define PGN_PROGRAM_MAGIC          0x4750u
#define PGN_PROGRAM_VERSION        1u

struct pgn_job_desc {
  uint32_t job_id;
  uint32_t generation;
  uint64_t program_addr;
  uint64_t table_cfg_addr;
  uint64_t graph_desc_addr;
  uint32_t graph_count;
  uint32_t output_stride;
  uint64_t output_base;
  uint64_t status_base;
  uint64_t weight_base;
};

struct pgn_graph_desc {
  uint16_t num_nodes;
  uint16_t num_edges;
  uint8_t num_slots;
  uint8_t reserved0[3];
  uint64_t rowptr_addr;
  uint64_t colidx_addr;
  uint64_t node_attr_addr;
  uint64_t edge_attr_addr;
  uint8_t reserved1[24];
};

struct pgn_status_record {
  uint32_t graph_index;
  uint32_t job_id;
  uint8_t code;
  uint8_t flags;
  uint16_t reserved;
  uint32_t valid_word;
};

struct pgn_completion {
  uint32_t job_id;
  uint8_t code;
  uint8_t reserved[3];
  uint32_t graphs_faulted;
  uint32_t valid_word;
};

#endif
