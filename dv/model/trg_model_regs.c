#include <string.h>

#include "trg_model_core.h"

#define TRG_ID 0x54524743u

enum trg_addr {
    ADDR_ID = 0x000,
    ADDR_CTRL = 0x004,
    ADDR_STATUS = 0x008,
    ADDR_FREQ = 0x00C,
    ADDR_MODE = 0x010,
    ADDR_BPS = 0x014,
    ADDR_LFSR_TAPS = 0x018,
    ADDR_SEED_X = 0x01C,
    ADDR_SEED_Y = 0x020,
    ADDR_LOOP = 0x024,
    ADDR_LOOP_INIT = 0x028,
    ADDR_LOCK = 0x02C,
    ADDR_SLIP = 0x030,
    ADDR_SLIPS_X = 0x040,
    ADDR_SLIPS_Y = 0x044,
    ADDR_CORR_X = 0x048,
    ADDR_CORR_Y = 0x04C,
    ADDR_LOSSES = 0x050,
    ADDR_SUPERFRAMES = 0x054,
    ADDR_PILOT_POWER = 0x060,
    ADDR_ERROR_POWER = 0x064
};

/* shadow register and its defined bits */
static uint32_t *mode_register(struct trg_regs *regs, int addr, uint32_t *mask)
{
    switch (addr) {
    case ADDR_MODE:
        *mask = 0x7F7F;
        return &regs->mode;
    case ADDR_BPS:
        *mask = 0x1F;
        return &regs->bps;
    case ADDR_LFSR_TAPS:
        *mask = 0xFFFFFFFFu;
        return &regs->taps;
    case ADDR_SEED_X:
        *mask = 0xFFFFFFFFu;
        return &regs->seed_x;
    case ADDR_SEED_Y:
        *mask = 0xFFFFFFFFu;
        return &regs->seed_y;
    case ADDR_LOOP:
        *mask = 0xFF1;
        return &regs->loop;
    case ADDR_LOOP_INIT:
        *mask = 0xFFFFFF;
        return &regs->loop_init;
    case ADDR_LOCK:
        *mask = 0xFFFF7F;
        return &regs->lock;
    case ADDR_SLIP:
        *mask = 0xFFF;
        return &regs->slip;
    default:
        return 0;
    }
}

static uint32_t saturate32(double value)
{
    return value >= 4294967295.0 ? 0xFFFFFFFFu : (uint32_t)value;
}

/* ready after edge x. Either reset at edge e holds STATUS low after edges
 * e to e + TRG_TABLES_BUSY - 1, and a superframe start at edge
 * e + TRG_TABLES_BUSY is the first that can commit. */
static int tables_ready(const struct trg_core *core, int64_t edge)
{
    return edge >= core->tables_trigger + TRG_TABLES_BUSY;
}

void trg_regs_reset(struct trg_core *core)
{
    trg_regs_default(&core->shadow);
    core->commit_pending = 0;
    core->commit_taken = 0;
    memset(core->counters, 0, sizeof(core->counters));
    memset(core->snapshot, 0, sizeof(core->snapshot));
    core->pilot_power_reg = 0;
    core->error_power_reg = 0;
    core->tables_trigger = core->edge;
}

void trg_apply_events(struct trg_core *core, uint32_t *delta)
{
    while (core->event_head < core->event_tail) {
        struct trg_event *event = &core->events[core->event_head % core->event_cap];
        if (event->edge > core->edge)
            break;
        core->lock_reg = event->lock_state;
        if (event->closed) {
            core->pilot_power_reg = saturate32(event->pilot_power);
            core->error_power_reg = saturate32(event->error_power);
        }
        for (int c = 0; c < TRG_COUNTERS; c++) {
            uint64_t sum = (uint64_t)delta[c] + event->delta[c];
            delta[c] = sum > 0xFFFFFFFFu ? 0xFFFFFFFFu : (uint32_t)sum;
        }
        core->event_head++;
    }
}

/* register side of one edge, the caller applies rst_n afterwards */
void trg_regs_edge(struct trg_core *core, int rst_n, int presetn, int in_valid, int in_sof,
                   int apb_write, int apb_addr, uint32_t apb_wdata, int apb_strb, int *commit)
{
    uint32_t delta[TRG_COUNTERS];
    int addr = apb_addr & 0xFFC;
    int accepted_sof = rst_n && in_valid && in_sof;

    /* the register file takes presetn one edge late, where pready is low */
    int reset_registers = !core->presetn_last;
    core->presetn_last = presetn;

    /* the superframe counter counts a word at the edge after it, rst_n or not */
    int count_sof = core->sof_last;
    core->sof_last = accepted_sof;

    /* counters */
    memset(delta, 0, sizeof(delta));
    if (!rst_n)
        trg_drop_due_events(core);
    trg_apply_events(core, delta);
    if (count_sof)
        delta[TRG_SUPERFRAMES]++;
    int command = apb_write && addr == ADDR_CTRL && (apb_strb & 1);
    if (command && (apb_wdata & 2))
        memcpy(core->snapshot, core->counters, sizeof(core->snapshot));
    if (command && (apb_wdata & 4)) {
        memset(core->counters, 0, sizeof(core->counters));
    } else {
        for (int c = 0; c < TRG_COUNTERS; c++) {
            uint64_t sum = (uint64_t)core->counters[c] + delta[c];
            core->counters[c] = sum > 0xFFFFFFFFu ? 0xFFFFFFFFu : (uint32_t)sum;
        }
    }

    /* a commit at the edge before clears the request here, unless rst_n
     * discards its word and with it the commit */
    if (core->commit_taken && rst_n)
        core->commit_pending = 0;
    if (core->commit_taken && !rst_n)
        core->commits--;
    core->commit_taken = 0;

    /* writes */
    if (apb_write) {
        uint32_t mask;
        uint32_t *reg = mode_register(&core->shadow, addr, &mask);
        if (reg) {
            uint32_t bytes = 0;
            for (int b = 0; b < 4; b++)
                if (apb_strb & (1 << b))
                    bytes |= 0xFFu << (8 * b);
            *reg = ((*reg & ~bytes) | (apb_wdata & bytes)) & mask;
        }
        if (command && (apb_wdata & 1))
            core->commit_pending = 1;
    }

    if (reset_registers)
        trg_regs_reset(core);
    if (!rst_n)
        core->tables_trigger = core->edge;

    /* The word takes the set as it stands after this edge's writes, taps
     * included. The request reads as pending until the next edge. */
    *commit = accepted_sof && core->commit_pending && tables_ready(core, core->edge);
    if (*commit) {
        core->active = core->shadow;
        core->commit_taken = 1;
        core->commits++;
    }
}

uint32_t trg_regs_read(const struct trg_core *core, int apb_addr)
{
    int addr = apb_addr & 0xFFC;
    struct trg_regs shadow = core->shadow;
    uint32_t mask;
    uint32_t *reg = mode_register(&shadow, addr, &mask);

    if (reg)
        return *reg;
    switch (addr) {
    case ADDR_ID:
        return TRG_ID;
    case ADDR_CTRL:
        return (uint32_t)core->commit_pending;
    case ADDR_STATUS:
        return (uint32_t)(core->lock_reg | core->commit_pending << 1 |
                          tables_ready(core, core->edge) << 2 | core->framed_reg << 3);
    case ADDR_FREQ:
        return (uint32_t)(int32_t)core->freq_reg;
    case ADDR_SLIPS_X:
        return core->snapshot[TRG_SLIPS_X];
    case ADDR_SLIPS_Y:
        return core->snapshot[TRG_SLIPS_Y];
    case ADDR_CORR_X:
        return core->snapshot[TRG_CORR_X];
    case ADDR_CORR_Y:
        return core->snapshot[TRG_CORR_Y];
    case ADDR_LOSSES:
        return core->snapshot[TRG_LOSSES];
    case ADDR_SUPERFRAMES:
        return core->snapshot[TRG_SUPERFRAMES];
    case ADDR_PILOT_POWER:
        return core->pilot_power_reg;
    case ADDR_ERROR_POWER:
        return core->error_power_reg;
    default:
        return 0;
    }
}
