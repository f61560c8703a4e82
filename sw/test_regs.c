#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "wtn_regs.h"

struct header_value {
    const char *name;
    unsigned long value;
    int seen;
};

/* every dump line must match exactly one of these, and every one must be in the dump */
#define VALUE(name) {#name, (unsigned long)(WTN_##name), 0}
#define FIELD(name) VALUE(name##_SHIFT), VALUE(name##_MASK)

static struct header_value header[] = {
    VALUE(REG_ID), VALUE(REG_CFG_SESSION), VALUE(REG_CFG_CAPTURE), VALUE(REG_CFG_QCH),
    VALUE(REG_CFG_QTIMEOUT), VALUE(REG_CFG_OTP_BASE), VALUE(REG_CFG_OTP), VALUE(REG_CFG_DIAG),
    VALUE(REG_CMD), VALUE(REG_STATUS), VALUE(REG_PREDICT), VALUE(REG_CYCLES),
    VALUE(REG_FAIL_MAP), VALUE(REG_ERR), VALUE(REG_FAULT), VALUE(REG_IRQ_EN),
    VALUE(REG_IRQ_STATUS), VALUE(REG_DIAG), VALUE(REG_DIAG_ROW), VALUE(REG_MISR_LO),
    VALUE(REG_MISR_HI), VALUE(REG_COMP_STATUS), VALUE(REG_CFG_SHIFT), VALUE(REG_CFG_TP),
    VALUE(REG_DIAG_OBS), VALUE(REG_ATE_TP),
    {"REG_DIAG_DATA0", WTN_REG_DIAG_DATA(0), 0}, {"REG_DIAG_DATA1", WTN_REG_DIAG_DATA(1), 0},
    {"REG_DIAG_DATA2", WTN_REG_DIAG_DATA(2), 0}, {"REG_DIAG_DATA3", WTN_REG_DIAG_DATA(3), 0},
    {"REG_DIAG_DATA4", WTN_REG_DIAG_DATA(4), 0},
    {"REG_ATE_MASK0", WTN_REG_ATE_MASK(0), 0}, {"REG_ATE_MASK1", WTN_REG_ATE_MASK(1), 0},
    {"REG_ATE_MASK2", WTN_REG_ATE_MASK(2), 0}, {"REG_ATE_MASK3", WTN_REG_ATE_MASK(3), 0},
    {"REG_ATE_MASK4", WTN_REG_ATE_MASK(4), 0},
    VALUE(DIAG_DATA_WORDS), VALUE(ATE_MASK_WORDS), VALUE(ID_VALUE),

    FIELD(CFG_SESSION_MODE), FIELD(CFG_SESSION_STOP_ON_FAIL), FIELD(CFG_SESSION_SLICES),
    FIELD(CFG_SESSION_PATS), FIELD(CFG_SESSION_CHAIN_LEN), VALUE(CFG_SESSION_RESET),
    VALUE(MODE_SLICE), VALUE(MODE_KEYON),
    {"CFG_SESSION_WRITABLE",
     WTN_CFG_SESSION_MODE_MASK | WTN_CFG_SESSION_STOP_ON_FAIL_MASK | WTN_CFG_SESSION_SLICES_MASK |
         WTN_CFG_SESSION_PATS_MASK | WTN_CFG_SESSION_CHAIN_LEN_MASK,
     0},

    FIELD(CFG_CAPTURE_PULSES0), FIELD(CFG_CAPTURE_PULSES1), FIELD(CFG_CAPTURE_PULSES2),
    FIELD(CFG_CAPTURE_PULSES3), FIELD(CFG_CAPTURE_GROUP_MASK), FIELD(CFG_CAPTURE_STAGGER),
    FIELD(CFG_CAPTURE_LAUNCH),
    VALUE(CFG_CAPTURE_RESET),
    {"CFG_CAPTURE_WRITABLE",
     WTN_CFG_CAPTURE_PULSES0_MASK | WTN_CFG_CAPTURE_PULSES1_MASK | WTN_CFG_CAPTURE_PULSES2_MASK |
         WTN_CFG_CAPTURE_PULSES3_MASK | WTN_CFG_CAPTURE_GROUP_MASK_MASK |
         WTN_CFG_CAPTURE_STAGGER_MASK | WTN_CFG_CAPTURE_LAUNCH_MASK,
     0},

    FIELD(CFG_SHIFT_PHASE), VALUE(CFG_SHIFT_RESET),
    {"CFG_SHIFT_WRITABLE", WTN_CFG_SHIFT_PHASE_MASK, 0},

    FIELD(CFG_TP_TP_ENABLE), VALUE(CFG_TP_RESET),
    {"CFG_TP_WRITABLE", WTN_CFG_TP_TP_ENABLE_MASK, 0},
    VALUE(ATE_TP_RESET), {"ATE_TP_WRITABLE", 0xFFFFFFFFu, 0},

    FIELD(CFG_QCH_RETRIES), FIELD(CFG_QCH_RETRY_WAIT), FIELD(CFG_QCH_RESET_HOLD),
    FIELD(CFG_QCH_WAKE_ABORT), VALUE(CFG_QCH_RESET),
    {"CFG_QCH_WRITABLE",
     WTN_CFG_QCH_RETRIES_MASK | WTN_CFG_QCH_RETRY_WAIT_MASK | WTN_CFG_QCH_RESET_HOLD_MASK |
         WTN_CFG_QCH_WAKE_ABORT_MASK,
     0},

    FIELD(CFG_QTIMEOUT_CYCLES), VALUE(CFG_QTIMEOUT_RESET),
    {"CFG_QTIMEOUT_WRITABLE", WTN_CFG_QTIMEOUT_CYCLES_MASK, 0},
    FIELD(CFG_OTP_BASE_BASE), VALUE(CFG_OTP_BASE_RESET),
    {"CFG_OTP_BASE_WRITABLE", WTN_CFG_OTP_BASE_BASE_MASK, 0},
    FIELD(CFG_OTP_RETRIES), FIELD(CFG_OTP_PREADY_TIMEOUT), VALUE(CFG_OTP_RESET),
    {"CFG_OTP_WRITABLE", WTN_CFG_OTP_RETRIES_MASK | WTN_CFG_OTP_PREADY_TIMEOUT_MASK, 0},
    FIELD(CFG_DIAG_ENABLE), VALUE(CFG_DIAG_RESET),
    {"CFG_DIAG_WRITABLE", WTN_CFG_DIAG_ENABLE_MASK, 0},

    FIELD(CMD_OP), FIELD(CMD_SLICE), VALUE(CMD_NOP), VALUE(CMD_RUN), VALUE(CMD_RUN_SLICE),
    VALUE(CMD_ABORT), VALUE(CMD_CLEAR),

    FIELD(STATUS_BUSY), FIELD(STATUS_DONE), FIELD(STATUS_PASS), FIELD(STATUS_FAIL),
    FIELD(STATUS_ABORTED), FIELD(STATUS_DIAG_PENDING), FIELD(STATUS_READY),
    FIELD(STATUS_OTP_OPEN), FIELD(STATUS_PHASE), FIELD(STATUS_SLICE), FIELD(STATUS_WAKE_SEEN),
    FIELD(STATUS_DIAG_SESSION), FIELD(STATUS_ATE),
    VALUE(PHASE_IDLE), VALUE(PHASE_FETCH), VALUE(PHASE_QUIESCE), VALUE(PHASE_DENY_WAIT),
    VALUE(PHASE_ENTER), VALUE(PHASE_SHIFT), VALUE(PHASE_CAPTURE), VALUE(PHASE_SLICE_END),
    VALUE(PHASE_EXIT), VALUE(PHASE_RELEASE), VALUE(PHASE_ATE), VALUE(PHASE_LOCKOUT),

    FIELD(ERR_CODE), FIELD(ERR_SLICE), VALUE(ERR_NONE), VALUE(ERR_CFG), VALUE(ERR_OTP),
    VALUE(ERR_DENIED), VALUE(ERR_QTIMEOUT), VALUE(ERR_WATCHDOG),

    FIELD(FAULT_DET), FIELD(FAULT_INF),
    FIELD(IRQ_DONE), FIELD(IRQ_ERR), FIELD(IRQ_DIAG),
    {"IRQ_EN_WRITABLE", WTN_IRQ_DONE_MASK | WTN_IRQ_ERR_MASK | WTN_IRQ_DIAG_MASK, 0},

    FIELD(DIAG_VALID), FIELD(DIAG_NO_FAIL), FIELD(DIAG_INVALID), FIELD(DIAG_SLICE),
    FIELD(DIAG_INTERVAL), FIELD(DIAG_PATTERN),
    FIELD(DIAG_ROW_ROW), {"DIAG_ROW_WRITABLE", WTN_DIAG_ROW_ROW_MASK, 0},
};

#define HEADER_VALUES (sizeof header / sizeof header[0])

int main(int argc, char **argv)
{
    FILE *dump;
    char line[256];
    char name[128];
    unsigned long value;
    unsigned lines = 0;
    unsigned failures = 0;
    size_t i;

    if (argc != 2) {
        fprintf(stderr, "usage: %s <register dump>\n", argv[0]);
        return 2;
    }
    dump = fopen(argv[1], "r");
    if (dump == NULL) {
        perror(argv[1]);
        return 2;
    }

    while (fgets(line, sizeof line, dump) != NULL) {
        char extra;
        lines++;
        if (sscanf(line, "%127s %lx %c", name, &value, &extra) != 2) {
            printf("FAIL line %u not understood: %s", lines, line);
            failures++;
            continue;
        }
        for (i = 0; i < HEADER_VALUES; i++) {
            if (strcmp(header[i].name, name) == 0) break;
        }
        if (i == HEADER_VALUES) {
            printf("FAIL %s is not in the header\n", name);
            failures++;
        } else if (header[i].seen) {
            printf("FAIL %s appears twice in the dump\n", name);
            failures++;
        } else {
            header[i].seen = 1;
            if (header[i].value != value) {
                printf("FAIL %s: header 0x%08lx, RTL 0x%08lx\n", name, header[i].value, value);
                failures++;
            }
        }
    }
    fclose(dump);

    for (i = 0; i < HEADER_VALUES; i++) {
        if (!header[i].seen) {
            printf("FAIL %s is not in the dump\n", header[i].name);
            failures++;
        }
    }
    if (lines == 0) {
        printf("FAIL empty dump\n");
        failures++;
    }

    printf("test_regs: %u dump lines, %zu header values, %u failures\n", lines,
           (size_t)HEADER_VALUES, failures);
    printf("%d passed, %d failed\n", failures == 0, failures != 0);
    return failures == 0 ? 0 : 1;
}
