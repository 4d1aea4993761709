/* Dominica-AUD register map, descriptor, completion and result layouts */
#ifndef DMN_REGS_H
#define DMN_REGS_H

#include <stdint.h>

/* Register offsets */
#define DMN_ID                0x000u
#define DMN_BUILD             0x004u
#define DMN_CTRL              0x008u
#define DMN_ABORT             0x00Cu
#define DMN_STATUS            0x010u
#define DMN_ERROR             0x014u
#define DMN_FLAGS             0x018u
#define DMN_INT_STATUS        0x01Cu
#define DMN_INT_ENABLE        0x020u
#define DMN_RING_BASE         0x024u
#define DMN_RING_SIZE         0x028u
#define DMN_RING_HEAD         0x02Cu
#define DMN_RING_TAIL         0x030u
#define DMN_CQ_BASE           0x034u
#define DMN_CQ_SIZE           0x038u
#define DMN_CQ_HEAD           0x03Cu
#define DMN_CQ_TAIL           0x040u
#define DMN_SIG_TAG           0x044u
#define DMN_SIG_BASE          0x048u
#define DMN_SIG_SHAPE         0x04Cu
#define DMN_JOB_TAG           0x050u
#define DMN_JOB_INDEX         0x054u
#define DMN_JOB_SHAPE         0x058u
#define DMN_JOB_ANTENNAS      0x05Cu
#define DMN_JOB_INV_SIGMA2    0x060u
#define DMN_JOB_EXIT_LO       0x064u
#define DMN_JOB_EXIT_HI       0x068u
#define DMN_JOB_DECIDE_LO     0x06Cu
#define DMN_JOB_DECIDE_HI     0x070u
#define DMN_JOB_SIGS          0x074u
#define DMN_LAST_CYCLES       0x080u
#define DMN_LAST_UPDATES      0x084u
#define DMN_LAST_SWEEPS       0x088u

/* Context banks: context c at DMN_CTX_BANK(c), offsets within a bank */
#define DMN_CTX_BANK(c)       (0x100u + 0x40u * (c))
#define DMN_CTX_STATUS        0x00u
#define DMN_CTX_JOB_INDEX     0x04u
#define DMN_CTX_JOB_TAG       0x08u
#define DMN_CTX_JOB_SHAPE     0x0Cu
#define DMN_CTX_JOB_ANTENNAS  0x10u
#define DMN_CTX_JOB_INV_SIGMA2 0x14u
#define DMN_CTX_JOB_EXIT_LO   0x18u
#define DMN_CTX_JOB_EXIT_HI   0x1Cu
#define DMN_CTX_JOB_DECIDE_LO 0x20u
#define DMN_CTX_JOB_DECIDE_HI 0x24u
#define DMN_CTX_JOB_SIGS      0x28u
#define DMN_CTX_JOB_APS       0x2Cu

#define DMN_ID_VALUE          0x444D4E12u

/* ID */
#define DMN_ID_PRODUCT(v)     ((v) >> 8)
#define DMN_ID_MAJOR(v)       (((v) >> 4) & 0xFu)
#define DMN_ID_MINOR(v)       ((v) & 0xFu)

/* BUILD */
#define DMN_BUILD_LANES(v)    ((v) & 0xFFu)
#define DMN_BUILD_SAMPLE      (1u << 8)
#define DMN_BUILD_CONTEXTS(v) (((v) >> 9) & 0x3u)
#define DMN_BUILD_BANKS(v)    (((v) >> 11) & 0x7u)
#define DMN_BUILD_K_MAX(v)    (((v) >> 16) & 0xFFFFu)

/* CTRL */
#define DMN_CTRL_ENABLE       (1u << 0)
#define DMN_CTRL_STREAM_ENABLE (1u << 1)  /* sample variant only */

/* ABORT: names the job by its descriptor's ring pointer */
#define DMN_ABORT_REQUEST     (1u << 31)
#define DMN_ABORT_PTR(ptr)    (DMN_ABORT_REQUEST | ((ptr) & DMN_PTR_MASK))

/* STATUS */
#define DMN_STATUS_BUSY       (1u << 0)
#define DMN_STATUS_HALTED     (1u << 1)
#define DMN_STATUS_PHASE(v)   (((v) >> 4) & 0xFu)
#define DMN_STATUS_RING_EMPTY (1u << 16)
#define DMN_STATUS_CQ_FULL    (1u << 17)

/* CTX_STATUS, and the phases shown in STATUS and CTX_STATUS */
#define DMN_CTX_STATUS_BUSY   (1u << 0)
#define DMN_CTX_STATUS_PHASE(v) (((v) >> 4) & 0xFu)

enum dmn_phase {
  DMN_PHASE_IDLE     = 0,
  DMN_PHASE_FETCH    = 1,
  DMN_PHASE_CHECK    = 2,
  DMN_PHASE_LOAD     = 3,
  DMN_PHASE_SWEEP    = 4,
  DMN_PHASE_RESULTS  = 5,
  DMN_PHASE_DRAIN    = 6,
  DMN_PHASE_COMPLETE = 7,
  DMN_PHASE_CQ_WAIT  = 8,
  DMN_PHASE_HALTED   = 9,
  DMN_PHASE_SET_WAIT = 10,
  DMN_PHASE_BANK_WAIT = 11
};

/* ERROR (write one to clear) */
#define DMN_ERROR_HALT        (1u << 0)
#define DMN_ERROR_BUS         (1u << 1)
#define DMN_ERROR_PARAM       (1u << 2)
#define DMN_ERROR_ABORT       (1u << 3)
#define DMN_ERROR_STREAM      (1u << 4)

/* FLAGS (write one to clear) and completion flags */
#define DMN_FLAG_REJECTED       (1u << 0)
#define DMN_FLAG_SATURATED      (1u << 1)
#define DMN_FLAG_LIST_OVERFLOW  (1u << 2)
#define DMN_FLAG_EARLY_EXIT     (1u << 3)

/* INT_STATUS (write one to clear) and INT_ENABLE */
#define DMN_INT_DONE          (1u << 0)
#define DMN_INT_ERROR         (1u << 1)

/* Ring pointers: index in bits 15:0, wrap bit 16 */
#define DMN_PTR_INDEX(v)      ((v) & 0xFFFFu)
#define DMN_PTR_WRAP          (1u << 16)
#define DMN_PTR_MASK          0x1FFFFu

/* SIG_SHAPE and JOB_SHAPE */
#define DMN_SHAPE_K(v)        ((v) & 0xFFFFu)
#define DMN_SHAPE_L(v)        (((v) >> 16) & 0xFFu)
#define DMN_SIG_SHAPE_VALID   (1u << 31)
#define DMN_JOB_SHAPE_SWEEPS(v) (((v) >> 24) & 0xFFu)

/* CTX_JOB_APS: B of the AP word (0 for an ordinary job) and the job's first bank */
#define DMN_JOB_APS_COUNT(v)  ((v) & 0x7u)
#define DMN_JOB_APS_FIRST_BANK(v) (((v) >> 8) & 0x3u)

/* JOB_SIGS and CTX_JOB_SIGS: log2 of the signatures per user */
#define DMN_JOB_SIGS_LOG2(v)  ((v) & 0x3u)
#define DMN_LOG2_SIGS_MAX     3u

/* Completion status */
enum dmn_status {
  DMN_STATUS_OK           = 0,
  DMN_STATUS_PARAM_ERROR  = 1,
  DMN_STATUS_BUS_ERROR    = 2,
  DMN_STATUS_ABORTED      = 3,
  DMN_STATUS_STREAM_ERROR = 4
};

/* Fixed-point formats of the descriptor */
#define DMN_INV_SIGMA2_FRAC   29  /* U3.29 */
#define DMN_INV_M_FRAC        16  /* U0.16 */
#define DMN_GAMMA_FRAC        22  /* U17.22 */
#define DMN_GAMMA_BITS        39

/* Descriptor, 64 bytes, 64-byte aligned */
struct dmn_descriptor {
  uint32_t job_tag;
  uint16_t num_users;
  uint8_t  sig_len;
  uint8_t  sweep_limit;
  uint16_t num_antennas;
  uint16_t inv_m;
  uint32_t inv_sigma2;
  uint32_t sig_tag;
  uint32_t sig_base;
  uint32_t sy_base;
  uint32_t sy_pitch;
  uint32_t list_base;
  uint16_t list_capacity;
  uint8_t  sample_shift;
  uint8_t  log2_sigs;
  uint32_t conv_base;
  uint32_t ap_word;
  uint64_t exit_threshold;
  uint64_t decision_threshold;
};

/* AP word: B in bits 4:0, the 32-byte aligned AP table address above, zero
   for an ordinary job */
#define DMN_AP_WORD(table, b) (((uint32_t)(table) & ~0x1Fu) | ((uint32_t)(b) & 0x1Fu))
#define DMN_AP_WORD_COUNT(v)  ((v) & 0x1Fu)
#define DMN_AP_TABLE_ALIGN    32u

/* AP table: this header, 32-byte aligned, then B records. The beta table
   holds one column of K/S 16-bit U1.15 entries per AP, column i at
   beta_base + 2 * i * K/S. */
struct dmn_ap_header {
  uint32_t beta_base;         /* 16-byte aligned */
  uint32_t reserved_04[7];
};

struct dmn_ap_record {
  uint16_t num_antennas;
  uint16_t inv_m;             /* U0.16 */
  uint32_t inv_sigma2;        /* U3.29 */
  uint16_t weight;            /* U1.15, 1 to 0x8000 */
  uint8_t  sample_shift;
  uint8_t  reserved_0b;
  uint32_t reserved_0c;
  uint32_t sy_base;
  uint32_t sy_pitch;
  uint32_t reserved_18[2];
};

#define DMN_WEIGHT_ONE        0x8000u
#define DMN_BETA_ONE          0x8000u

/* Completion entry, 16 bytes */
struct dmn_completion {
  uint32_t job_tag;
  uint16_t desc_index;
  uint8_t  desc_wrap;
  uint8_t  status;
  uint8_t  flags;
  uint8_t  sweeps;
  uint16_t active_count;
  uint16_t list_count;
  uint16_t reserved_0e;
};

/* Active-list entry, 16 bytes. The largest gamma keeps its release 1.1
   place, so the second largest starts at bit 72 and spans gamma_hi and
   second_hi. The macros below put both together. data, sig_count and the
   second largest are zero at one signature per user. */
struct dmn_list_entry {
  uint16_t user;
  uint8_t  data;
  uint8_t  sig_count;
  uint32_t gamma_lo;
  uint32_t gamma_hi;
  uint32_t second_hi;
};

#define DMN_LIST_GAMMA(e) \
  ((uint64_t)(e).gamma_lo | ((uint64_t)((e).gamma_hi & 0x7Fu) << 32))
#define DMN_LIST_SECOND_GAMMA(e) \
  ((uint64_t)((e).gamma_hi >> 8) | ((uint64_t)((e).second_hi & 0x7FFFu) << 24))

/* Convergence record, 16 bytes: the largest |d| is split like gamma */
struct dmn_conv_record {
  uint8_t  sweep;
  uint8_t  reserved_01;
  uint16_t active_count;
  uint32_t max_abs_d_lo;
  uint32_t max_abs_d_hi;
  uint16_t rejected_count;
  uint16_t reserved_0e;
};

_Static_assert(sizeof(struct dmn_descriptor) == 64, "descriptor size");
_Static_assert(sizeof(struct dmn_completion) == 16, "completion size");
_Static_assert(sizeof(struct dmn_ap_header) == 32, "AP table header size");
_Static_assert(sizeof(struct dmn_ap_record) == 32, "AP record size");
_Static_assert(sizeof(struct dmn_list_entry) == 16, "list entry size");
_Static_assert(sizeof(struct dmn_conv_record) == 16, "record size");

#endif
