/* ========================================================================== */
/* scw_check.h                                                                */
/* Pass and fail bookkeeping of the model programs                            */
/* ========================================================================== */

#ifndef SCW_CHECK_H
#define SCW_CHECK_H

#include <stdio.h>

typedef struct {
    int passed;
    int failed;
} scw_check_t;

/* Each result line starts with PASS or FAIL so that the runner can count */
static inline void scw_check(scw_check_t *c, int ok, const char *name, const char *detail)
{
    if (ok) c->passed++;
    else c->failed++;
    printf("%s %s%s%s\n", ok ? "PASS" : "FAIL", name, detail && detail[0] ? ": " : "",
           detail ? detail : "");
    fflush(stdout);
}

/* A check on the known-issues list prints XFAIL with its reason instead of
   FAIL and does not fail the program */
static inline void scw_check_known(scw_check_t *c, int ok, const char *name, const char *detail,
                                   const char *reason)
{
    if (ok) {
        scw_check(c, 1, name, detail);
        return;
    }
    printf("XFAIL %s%s%s (%s)\n", name, detail && detail[0] ? ": " : "", detail ? detail : "", reason);
    fflush(stdout);
}

static inline int scw_check_done(const scw_check_t *c, const char *program)
{
    printf("%s: %d passed, %d failed\n", program, c->passed, c->failed);
    return c->failed ? 1 : 0;
}

#endif
