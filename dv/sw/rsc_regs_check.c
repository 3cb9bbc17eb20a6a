/* Register header compile check */

#include <assert.h>

#include "rsc_regs.h"

/* ID read values of both builds, the large build before and after its two-step engines */
#define RSC_ID_READ(engines, steps) \
  (RSC_PLACE(RSC_ID_IDENT, RSC_ID_IDENT_SHIFT, RSC_ID_IDENT_MASK) | \
   RSC_PLACE(RSC_ID_MAJOR, RSC_ID_MAJOR_SHIFT, RSC_ID_MAJOR_MASK) | \
   RSC_PLACE(RSC_ID_MINOR, RSC_ID_MINOR_SHIFT, RSC_ID_MINOR_MASK) | \
   RSC_PLACE(steps, RSC_ID_STEPS_SHIFT, RSC_ID_STEPS_MASK) | \
   RSC_PLACE(engines, RSC_ID_ENGINES_SHIFT, RSC_ID_ENGINES_MASK))
static_assert(RSC_ID_READ(8u, 1u) == 0x5CCC1218u, "ID of the large build at one step a clock");
static_assert(RSC_ID_READ(8u, 2u) == 0x5CCC1228u, "ID of the large build at two steps a clock");
static_assert(RSC_ID_READ(2u, 1u) == 0x5CCC1212u, "ID of the small build");
static_assert(RSC_FIELD(0x5CCC1228u, RSC_ID_VERSION_SHIFT, RSC_ID_VERSION_MASK) == RSC_ID_VERSION, "ID version");
static_assert(RSC_ID_VERSION == 0x12u, "ID version of release 1.2");

/* Register arrays */
static_assert(RSC_CFG_SLOT(3) + RSC_SLOT_STATUS == 0x1E0u, "status of slot 3");
static_assert(RSC_STAT_CPL(RSC_ST_DESC_ERR) == 0x418u, "DESC_ERR counter");

/* Field builders */
static_assert(RSC_PUNCT_R4_5 == 0x00570004u, "rate 4/5 puncture pattern");
static_assert(RSC_EDGE(15u, 9u, 1u, 2u) == 0x7CEu, "edge table row");
static_assert(RSC_PLACE(RSC_ALGORITHM_MAX_LOG_MAP, RSC_SLOT_OPTIONS_ALGORITHM_SHIFT,
                        RSC_SLOT_OPTIONS_ALGORITHM_MASK) == 0x200u, "SLOT_OPTIONS for max-log-MAP");
static_assert(RSC_ALGORITHM_SOVA_HAGENAUER == 0u && RSC_ALGORITHM_SOVA_BATTAIL == 1u, "SOVA algorithm values");

/* Ring entries */
static_assert(sizeof(struct rsc_desc) == 32u, "descriptor size");
static_assert(sizeof(struct rsc_cpl) == 16u, "completion size");
static_assert(RSC_DESC_WORD0(RSC_OP_DECODE, 1u, 16u, 3u, 0x12345678u) == 0x1234567803100101ull, "descriptor word 0");
static_assert(RSC_CPL_GET(0x01020305CAFE0001ull, TAG) == 0xCAFE0001ull, "completion tag");
static_assert(RSC_CPL_GET(0x01020305CAFE0001ull, STATUS) == RSC_ST_ABORTED, "completion status");
static_assert(RSC_CPL_GET(0x01020305CAFE0001ull, ITERS) == 3u, "completion iterations");
static_assert(RSC_CPL_GET(0x01020305CAFE0001ull, SQ_INDEX) == 0x0102u, "completion submission index");
