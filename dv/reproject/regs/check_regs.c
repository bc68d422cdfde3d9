#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "gfbc_reproject_regs.h"

struct reg {
    const char *name;
    uint32_t offset;
    int has_reset;
    uint32_t reset;
};

struct field {
    const char *reg;
    const char *name;
    uint32_t mask;
    uint32_t shift;
};

#define REG(name) {#name, GFBC_RP_##name##_OFFSET, 1, GFBC_RP_##name##_RESET}
#define POSE(k, reset) {"POSE" #k, GFBC_RP_POSE_OFFSET(k), 1, (reset)}
#define FIELD(reg, name) \
    {#reg, #name, GFBC_RP_##reg##_##name##_MASK, GFBC_RP_##reg##_##name##_SHIFT}

/* MESH_DATA has no reset value, because the vertex table is never cleared */
static const struct reg regs[] = {
    REG(ID),
    REG(CONFIG),
    REG(MAX_SIZE),
    REG(MESH_SIZE),
    REG(CTRL),
    REG(FRAME_SIZE),
    REG(FILL),
    REG(COMMIT),
    POSE(0, GFBC_RP_POSE_ONE_RESET),
    POSE(1, GFBC_RP_POSE_ZERO_RESET),
    POSE(2, GFBC_RP_POSE_ZERO_RESET),
    POSE(3, GFBC_RP_POSE_ZERO_RESET),
    POSE(4, GFBC_RP_POSE_ONE_RESET),
    POSE(5, GFBC_RP_POSE_ZERO_RESET),
    POSE(6, GFBC_RP_POSE_ZERO_RESET),
    POSE(7, GFBC_RP_POSE_ZERO_RESET),
    POSE(8, GFBC_RP_POSE_ONE_RESET),
    REG(MESH_ADDR),
    {"MESH_DATA", GFBC_RP_MESH_DATA_OFFSET, 0, 0},
    REG(STATUS),
    REG(IRQ_EN),
    REG(OUT_FRAMES),
    REG(OUT_LINE),
    REG(RANGE_COUNT),
};

static const struct field fields[] = {
    FIELD(CONFIG, PPC),
    FIELD(CONFIG, RING_LINES),
    FIELD(CONFIG, REACH),
    FIELD(CONFIG, LINE_DELAY),
    FIELD(MAX_SIZE, WIDTH),
    FIELD(MAX_SIZE, HEIGHT),
    FIELD(MESH_SIZE, COLUMNS),
    FIELD(MESH_SIZE, ROWS),
    FIELD(CTRL, ENABLE),
    FIELD(CTRL, BAND),
    FIELD(FRAME_SIZE, WIDTH),
    FIELD(FRAME_SIZE, HEIGHT),
    FIELD(FILL, COLOR),
    FIELD(COMMIT, COMMIT),
    {"POSE", "COEF", GFBC_RP_POSE_COEF_MASK, GFBC_RP_POSE_COEF_SHIFT},
    {"MESH_ADDR", "ADDR", GFBC_RP_MESH_ADDR_MASK, GFBC_RP_MESH_ADDR_SHIFT},
    FIELD(MESH_DATA, DU),
    FIELD(MESH_DATA, DV),
    FIELD(STATUS, RANGE),
    FIELD(STATUS, WINDOW),
    FIELD(STATUS, LATE),
    FIELD(STATUS, GEOMETRY),
    FIELD(STATUS, POSE),
    FIELD(STATUS, OUT_FRAME),
    FIELD(STATUS, IN_FRAME),
    FIELD(STATUS, ACTIVE),
    FIELD(STATUS, ACTIVE_BAND),
    {"IRQ_EN", "IRQ_EN", GFBC_RP_IRQ_EN_MASK, GFBC_RP_IRQ_EN_SHIFT},
    {"OUT_FRAMES", "COUNT", GFBC_RP_OUT_FRAMES_MASK, 0},
    {"OUT_LINE", "LINE", GFBC_RP_OUT_LINE_MASK, 0},
    {"RANGE_COUNT", "COUNT", GFBC_RP_RANGE_COUNT_MASK, 0},
};

static const struct {
    const char *name;
    uint32_t value;
} constants[] = {
    {"FRAME_WIDTH_MIN", GFBC_RP_FRAME_WIDTH_MIN},
    {"MESH_CHANNELS", GFBC_RP_MESH_CHANNELS},
    {"MESH_CELL", GFBC_RP_MESH_CELL},
    {"POSE_COUNT", GFBC_RP_POSE_COUNT},
    {"POSE_LINEAR_FRAC", GFBC_RP_POSE_LINEAR_FRAC},
    {"POSE_TRANSLATION_FRAC", GFBC_RP_POSE_TRANSLATION_FRAC},
    {"POSE_PERSPECTIVE_FRAC", GFBC_RP_POSE_PERSPECTIVE_FRAC},
};

#define COUNT(table) (sizeof(table) / sizeof(table[0]))

static int errors;

static void expect(int condition, const char *what)
{
    if (!condition) {
        fprintf(stderr, "gfbc_reproject_regs.h: %s\n", what);
        errors++;
    }
}

static int contiguous(uint32_t mask, uint32_t shift)
{
    uint32_t bits = mask >> shift;
    return mask != 0 && (bits & 1u) && ((bits + 1u) & bits) == 0 && (bits << shift) == mask;
}

static uint32_t field_value(uint32_t value, uint32_t mask, uint32_t shift)
{
    return (value & mask) >> shift;
}

int main(void)
{
    uint32_t columns = field_value(GFBC_RP_MESH_SIZE_RESET, GFBC_RP_MESH_SIZE_COLUMNS_MASK,
                                   GFBC_RP_MESH_SIZE_COLUMNS_SHIFT);
    uint32_t rows = field_value(GFBC_RP_MESH_SIZE_RESET, GFBC_RP_MESH_SIZE_ROWS_MASK,
                                GFBC_RP_MESH_SIZE_ROWS_SHIFT);

    /* offsets */
    for (unsigned i = 0; i < COUNT(regs); i++) {
        expect(regs[i].offset % 4u == 0, "offset not word aligned");
        expect(regs[i].offset < 0x1000u, "offset outside the 12-bit APB space");
        for (unsigned j = 0; j < i; j++)
            expect(regs[i].offset != regs[j].offset, "two registers at one offset");
    }

    /* field masks */
    for (unsigned i = 0; i < COUNT(fields); i++) {
        expect(contiguous(fields[i].mask, fields[i].shift), "field mask and shift disagree");
        for (unsigned j = 0; j < i; j++)
            if (!strcmp(fields[i].reg, fields[j].reg))
                expect((fields[i].mask & fields[j].mask) == 0, "two fields share a bit");
    }

    /* definitions that depend on each other */
    expect(GFBC_RP_FRAME_SIZE_RESET == GFBC_RP_MAX_SIZE_RESET,
           "FRAME_SIZE does not reset to the maximum");
    expect(GFBC_RP_POSE_OFFSET(GFBC_RP_POSE_COUNT - 1u) + 4u == GFBC_RP_MESH_ADDR_OFFSET,
           "POSE registers do not end before MESH_ADDR");
    uint32_t events = GFBC_RP_STATUS_RANGE_MASK | GFBC_RP_STATUS_WINDOW_MASK |
                      GFBC_RP_STATUS_LATE_MASK | GFBC_RP_STATUS_GEOMETRY_MASK |
                      GFBC_RP_STATUS_POSE_MASK | GFBC_RP_STATUS_OUT_FRAME_MASK |
                      GFBC_RP_STATUS_IN_FRAME_MASK;
    expect(GFBC_RP_STATUS_EVENTS_MASK == events, "STATUS event mask");
    expect(GFBC_RP_IRQ_EN_MASK == events, "IRQ_EN does not cover the event bits");
    expect(GFBC_RP_MESH_ENTRY(columns, columns - 1u, rows - 1u, GFBC_RP_MESH_CHANNELS - 1u) <=
               GFBC_RP_MESH_ADDR_MASK,
           "last vertex table entry does not fit MESH_ADDR");

    for (unsigned i = 0; i < COUNT(regs); i++) {
        if (regs[i].has_reset)
            printf("reg %s %03x %08x\n", regs[i].name, (unsigned)regs[i].offset,
                   (unsigned)regs[i].reset);
        else
            printf("reg %s %03x -\n", regs[i].name, (unsigned)regs[i].offset);
    }
    for (unsigned i = 0; i < COUNT(fields); i++)
        printf("field %s %s %08x\n", fields[i].reg, fields[i].name, (unsigned)fields[i].mask);
    for (unsigned i = 0; i < COUNT(constants); i++)
        printf("const %s %u\n", constants[i].name, (unsigned)constants[i].value);
    return errors ? 1 : 0;
}
