/* Register header values */

#include <stdio.h>
#include <string.h>

#include "../../../sw/gsl_regs.h"

/* Plain values */
#define PLAIN(X)                                                                  \
  X(GSL_ID_OFFSET) X(GSL_ID_VALUE) X(GSL_VERSION_OFFSET) X(GSL_CTRL_OFFSET)       \
  X(GSL_LANE_ENABLE_OFFSET) X(GSL_LANE_COUNT_OFFSET) X(GSL_LANE_POLICY_OFFSET)    \
  X(GSL_LANE_TIMING_OFFSET) X(GSL_LANE_ERROR_OFFSET) X(GSL_WAKE_OFFSET)           \
  X(GSL_VC_ENABLE_OFFSET) X(GSL_WAIT_TIMEOUT_OFFSET) X(GSL_ACK_OFFSET)            \
  X(GSL_NACK_REPEAT_OFFSET) X(GSL_INIT_INTERVAL_OFFSET)                           \
  X(GSL_SCHEDULE_SLOTS_OFFSET) X(GSL_BCAST_ACCEPT_OFFSET) X(GSL_BCAST_RATE_OFFSET) \
  X(GSL_STATUS_OFFSET) X(GSL_LANE_STATUS_OFFSET) X(GSL_LANE_PARTNER_OFFSET)       \
  X(GSL_LANE_STATE_OFFSET) X(GSL_VC_CREDIT0_OFFSET) X(GSL_VC_CREDIT1_OFFSET)      \
  X(GSL_VC_STATUS_OFFSET) X(GSL_LANE_POWER_OFFSET) X(GSL_IRQ_STATUS_OFFSET)       \
  X(GSL_IRQ_ENABLE_OFFSET) X(GSL_IRQ_ALL_MASK) X(GSL_SCHEDULE_STATUS_OFFSET)      \
  X(GSL_ECC_CAPTURE_OFFSET) X(GSL_FRAME_CRC_ERRORS_OFFSET)                        \
  X(GSL_STRUCTURE_ERRORS_OFFSET) X(GSL_CTRL_CRC_ERRORS_OFFSET)                    \
  X(GSL_NACKS_SENT_OFFSET) X(GSL_NACKS_RECEIVED_OFFSET) X(GSL_NACKS_IGNORED_OFFSET) \
  X(GSL_RETRIES_SENT_OFFSET) X(GSL_FRAMES_RESENT_OFFSET) X(GSL_RESTARTS_OFFSET)   \
  X(GSL_RESYNCS_OFFSET) X(GSL_RETRY_ECC_SINGLE_OFFSET) X(GSL_RETRY_ECC_DOUBLE_OFFSET) \
  X(GSL_BCAST_LOCAL_REJECTED_OFFSET) X(GSL_BCAST_DROPPED_OFFSET)                  \
  X(GSL_BCAST_LINK_REJECTED_OFFSET) X(GSL_BCAST_LOCAL_ACCEPTED_OFFSET)            \
  X(GSL_BCAST_LINK_ACCEPTED_OFFSET) X(GSL_BCAST_TX_FRAMES_OFFSET)                 \
  X(GSL_BCAST_RX_FRAMES_OFFSET) X(GSL_BCAST_ECC_SINGLE_OFFSET)                    \
  X(GSL_BCAST_ECC_DOUBLE_OFFSET) X(GSL_BCAST_RESTART_DROPS_OFFSET)                \
  X(GSL_SCHED_ENTRIES)

/* Fields, each with _MASK and _SHIFT */
#define FIELDS(X)                                                                 \
  X(GSL_VERSION_MINOR) X(GSL_VERSION_MAJOR) X(GSL_VERSION_LANES) X(GSL_VERSION_VCS) \
  X(GSL_LINK_ENABLE) X(GSL_LINK_SOFT_RESET) X(GSL_LANE_ENABLE) X(GSL_LANE_COUNT)  \
  X(GSL_LANE_COUNT_FIXED) X(GSL_LANE_UP_THRESHOLD) X(GSL_LANE_DOWN_THRESHOLD)     \
  X(GSL_LANE_WINDOW) X(GSL_LANE_DWELL) X(GSL_ERROR_THRESHOLD) X(GSL_ERROR_LEAK)   \
  X(GSL_WAKE_LEAD) X(GSL_JOIN_GUARD) X(GSL_VC_ENABLE) X(GSL_WAIT_TIMEOUT)         \
  X(GSL_ACK_FRAMES) X(GSL_ACK_ON_SIF) X(GSL_ACK_TIMER) X(GSL_NACK_REPEAT)         \
  X(GSL_INIT_INTERVAL) X(GSL_SCHED_SLOTS) X(GSL_BC_MIN_INTERVAL) X(GSL_BC_TIMEOUT) \
  X(GSL_BC_TX_INTERVAL) X(GSL_LINK_UP) X(GSL_LINK_FRESH) X(GSL_TX_POLARITY)       \
  X(GSL_RX_POLARITY) X(GSL_RX_ERROR_STATE) X(GSL_OUTSTANDING) X(GSL_LANE_ACTIVE)  \
  X(GSL_LANE_RX_HEALTHY) X(GSL_TX_MAP) X(GSL_RX_MAP) X(GSL_PARTNER_HEALTH)        \
  X(GSL_VC_BABBLING) X(GSL_LANE_TX_ASLEEP) X(GSL_LANE_RX_ASLEEP)                  \
  X(GSL_LANE_COUNT_NOW) X(GSL_IRQ_LINK_UP) X(GSL_IRQ_LINK_DOWN)                   \
  X(GSL_IRQ_LANE_UNHEALTHY) X(GSL_IRQ_ECC_DOUBLE) X(GSL_IRQ_ECC_SINGLE)           \
  X(GSL_IRQ_CREDIT_VIOLATION) X(GSL_IRQ_NACK_RECEIVED) X(GSL_IRQ_NACK_SENT)       \
  X(GSL_IRQ_FRAME_ERROR) X(GSL_IRQ_RESTART) X(GSL_IRQ_RESYNC) X(GSL_IRQ_BCAST_LOSS) \
  X(GSL_IRQ_VC_BABBLING) X(GSL_SCHED_SLOT) X(GSL_ECC_ADDRESS) X(GSL_ECC_VC)       \
  X(GSL_ECC_SOURCE) X(GSL_ECC_OVERFLOW) X(GSL_ECC_UNCORRECTABLE) X(GSL_ECC_VALID) \
  X(GSL_VC_PRIORITY) X(GSL_VC_MAX_FRAME) X(GSL_VC_BANDWIDTH)

/* Values of one argument */
#define INDEXED(X)                                                                \
  X(GSL_VC_CREDIT_OFFSET) X(GSL_VC_CONFIG_OFFSET) X(GSL_VC_BANDWIDTH_OFFSET)      \
  X(GSL_LANE_CODE_ERRORS_OFFSET) X(GSL_LANE_ALIGN_ERRORS_OFFSET)                  \
  X(GSL_LANE_WORD_ERRORS_OFFSET) X(GSL_LANE_HEALTH_LOSSES_OFFSET)                 \
  X(GSL_VC_TX_FRAMES_OFFSET) X(GSL_VC_RX_FRAMES_OFFSET) X(GSL_VC_TX_PACKETS_OFFSET) \
  X(GSL_VC_RX_PACKETS_OFFSET) X(GSL_VC_CREDIT_VIOLATIONS_OFFSET)                  \
  X(GSL_VC_ECC_SINGLE_OFFSET) X(GSL_VC_ECC_DOUBLE_OFFSET) X(GSL_SCHEDULE_OFFSET)

/* Fields of one argument, each with _MASK and _SHIFT */
#define INDEXED_FIELDS(X) X(GSL_LANE_STATE) X(GSL_TX_CREDIT) X(GSL_SCHED_ENTRY)

/* The include guard has no value */
#define GUARD "GSL_REGS_H"

#define NAME(m) #m,
#define FIELD_NAMES(m) #m "_MASK", #m "_SHIFT",

static const char *const listed[] = {PLAIN(NAME) FIELDS(FIELD_NAMES) INDEXED(NAME)
                                         INDEXED_FIELDS(FIELD_NAMES) GUARD};

#define LISTED (int)(sizeof listed / sizeof listed[0])

/* Verilator builds this file as C++, so keep C linkage for the testbench */
#ifdef __cplusplus
extern "C" {
long long gsl_header_value(const char *name, int index);
int       gsl_header_unlisted(const char *path, int *macros);
int       gsl_header_unchecked(void);
}
#endif

static int asked[sizeof listed / sizeof listed[0]];

static int find(const char *name)
{
  for (int i = 0; i < LISTED; i++) {
    if (strcmp(name, listed[i]) == 0) return i;
  }
  return -1;
}

/* Value of a listed macro, -1 for a name the list lacks */
long long gsl_header_value(const char *name, int index)
{
  unsigned n = (unsigned)index;
  int      at = find(name);

  if (at < 0) return -1;
  asked[at] = 1;

#define PLAIN_VALUE(m) \
  if (strcmp(name, #m) == 0) return (long long)(m);
#define FIELD_VALUE(m)                                           \
  if (strcmp(name, #m "_MASK") == 0) return (long long)m##_MASK; \
  if (strcmp(name, #m "_SHIFT") == 0) return (long long)m##_SHIFT;
#define INDEXED_VALUE(m) \
  if (strcmp(name, #m) == 0) return (long long)m(n);
#define INDEXED_FIELD_VALUE(m)                                      \
  if (strcmp(name, #m "_MASK") == 0) return (long long)m##_MASK(n); \
  if (strcmp(name, #m "_SHIFT") == 0) return (long long)m##_SHIFT(n);

  PLAIN(PLAIN_VALUE)
  FIELDS(FIELD_VALUE)
  INDEXED(INDEXED_VALUE)
  INDEXED_FIELDS(INDEXED_FIELD_VALUE)
  return -1;
}

/* Count the header's GSL_ macros and report those the list lacks */
int gsl_header_unlisted(const char *path, int *macros)
{
  FILE *file = fopen(path, "r");
  char  line[256];
  char  name[128];
  int   unlisted = 0;

  *macros = 0;
  if (file == NULL) {
    printf("FAIL cannot open %s\n", path);
    return -1;
  }
  while (fgets(line, sizeof line, file) != NULL) {
    if (sscanf(line, " # define %127[A-Za-z0-9_]", name) != 1) continue;
    if (strncmp(name, "GSL_", 4) != 0) continue;
    (*macros)++;
    if (find(name) < 0) {
      printf("FAIL header macro %s is not in the list\n", name);
      unlisted++;
    }
  }
  fclose(file);
  return unlisted;
}

/* Report listed macros that the testbench never compared */
int gsl_header_unchecked(void)
{
  int unchecked = 0;

  for (int i = 0; i < LISTED; i++) {
    if (!asked[i] && strcmp(listed[i], GUARD) != 0) {
      printf("FAIL listed macro %s was never compared\n", listed[i]);
      unchecked++;
    }
  }
  return unchecked;
}
