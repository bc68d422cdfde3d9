# reprojection register header against the register map of the model and the reset values of
# the specification

RP_REGS_OUT := $(or $(BUILD),build)/reproject/regs
RP_REGS_PYTHON = $(or $(RP_PYTHON),$(PYTHON),python3)
CC ?= cc

# CONFIG, MAX_SIZE, MESH_SIZE and FRAME_SIZE reset to values of the build, so they are taken at
# the defaults of the specification's configuration table, as the header takes them
define RP_REGS_SCRIPT
import re
import sys

sys.path.insert(0, "dv/reproject/model")
import rp_model

spec = open("doc/reproject.rst").read().splitlines()


def list_table(start):
    while not spec[start].startswith(".. list-table::"):
        start += 1
    rows = []
    for line in spec[start + 1:]:
        if line and not line.startswith(" "):
            break
        row = re.match(r"   \* -(.*)", line)
        cell = re.match(r"     -(.*)", line)
        if row:
            rows.append([row.group(1).strip()])
        elif cell:
            rows[-1].append(cell.group(1).strip())
        elif line.startswith("       ") and rows:
            rows[-1][-1] += " " + line.strip()
    return rows[1:]


def bits_mask(bits):
    high, _, low = bits.partition(":")
    low = int(low or high)
    return ((1 << (int(high) - low + 1)) - 1) << low, low


config = {row[0].strip("`"): int(row[1])
          for row in list_table(spec.index(".. list-table:: Configuration fields"))}
build = rp_model.Build("default", config["pixels_per_clk"], config["max_width"],
                       config["max_height"], config["ring_lines"])

# registers, field masks and reset values of the specification
spec_offsets, spec_resets, spec_fields = {}, {}, {}
names = []
for offset, name, field, bits, _, reset, _ in list_table(spec.index("Registers")):
    if offset:
        first, _, last = offset.partition(" to ")
        prefix = re.match(r"[A-Z_]*", name).group(0)
        count = (int(last, 16) - int(first, 16)) // 4 + 1 if last else 1
        names = [prefix + str(k) if last else name for k in range(count)]
        for k, register in enumerate(names):
            spec_offsets[register] = int(first, 16) + 4 * k
            spec_resets[register] = 0
    mask, low = bits_mask(bits)
    for k, register in enumerate(names):
        spec_fields[register, field] = mask
        value = reset.strip("`")
        if value == "none" or spec_resets[register] is None:
            spec_resets[register] = None
            continue
        if value == "build":
            value = build.read_only_value(spec_offsets[register]) & mask
        elif value == "identity":
            value = rp_model.POSE_IDENTITY[k] << low & mask
        elif value in ("max_width", "max_height"):
            value = getattr(build, value) << low
        else:
            value = int(value, 0) << low
        spec_resets[register] |= value
    if len(names) > 1:
        spec_fields[re.match(r"[A-Z_]*", names[0]).group(0), field] = mask

# the header as printed
header_regs, header_fields, header_constants = {}, {}, {}
for line in open(sys.argv[1]):
    kind, *words = line.split()
    if kind == "reg":
        reset = None if words[2] == "-" else int(words[2], 16)
        header_regs[words[0]] = (int(words[1], 16), reset)
    elif kind == "field":
        header_fields[words[0], words[1]] = int(words[2], 16)
    elif kind == "const":
        header_constants[words[0]] = int(words[1])

model_constants = {
    "FRAME_WIDTH_MIN": rp_model.MIN_WIDTH, "MESH_CHANNELS": rp_model.CHANNELS,
    "MESH_CELL": rp_model.CELL, "POSE_COUNT": len(rp_model.POSE_IDENTITY),
    "POSE_LINEAR_FRAC": rp_model.POSE_FRACTION[0],
    "POSE_TRANSLATION_FRAC": rp_model.POSE_FRACTION[2],
    "POSE_PERSPECTIVE_FRAC": rp_model.POSE_FRACTION[6],
}


def show(value):
    return "none" if value is None else "%08x" % value


problems = []
for name in sorted(set(rp_model.REGISTERS) | set(header_regs) | set(spec_offsets)):
    model_offset = rp_model.REGISTERS.get(name)
    if model_offset is None:
        problems.append("%s is not a register of the model" % name)
        continue
    if name not in spec_offsets:
        problems.append("%s is missing from the specification's register table" % name)
    elif spec_offsets[name] != model_offset:
        problems.append("%s at 0x%03x in the specification, 0x%03x in the model"
                        % (name, spec_offsets[name], model_offset))
    if name not in header_regs:
        problems.append("%s is missing from the header" % name)
        continue
    offset, reset = header_regs[name]
    if offset != model_offset:
        problems.append("%s at 0x%03x in the header, 0x%03x in the model"
                        % (name, offset, model_offset))
    if name in spec_resets and reset != spec_resets[name]:
        problems.append("%s resets to %s in the header, %s in the specification"
                        % (name, show(reset), show(spec_resets[name])))
for (register, field), mask in sorted(header_fields.items()):
    if (register, field) not in spec_fields:
        problems.append("field %s.%s is not in the specification" % (register, field))
    elif mask != spec_fields[register, field]:
        problems.append("field %s.%s is %08x in the header, %08x in the specification"
                        % (register, field, mask, spec_fields[register, field]))
for name, value in sorted(model_constants.items()):
    if header_constants.get(name) != value:
        problems.append("%s is %s in the header, %d in the model"
                        % (name, header_constants.get(name, "missing"), value))

for problem in problems:
    print("mismatch: " + problem)
if problems:
    print("FAIL rp_register_header: %s (%d mismatches)" % (problems[0], len(problems)))
    sys.exit(1)
print("PASS rp_register_header")
endef

.PHONY: test-rp-regs

test-rp-regs: export RP_REGS_COMPARE = $(RP_REGS_SCRIPT)

test-rp-regs: dv/reproject/regs/check_regs.c sw/gfbc_reproject_regs.h \
		dv/reproject/model/rp_model.py doc/reproject.rst
	@rm -rf $(RP_REGS_OUT) && mkdir -p $(RP_REGS_OUT)
	@$(CC) -std=c99 -Wall -Wextra -Werror -O2 -Isw -o $(RP_REGS_OUT)/check_regs \
		dv/reproject/regs/check_regs.c > $(RP_REGS_OUT)/cc.log 2>&1 || \
		{ cat $(RP_REGS_OUT)/cc.log; echo "FAIL rp_register_header: check_regs does not compile"; \
		exit 1; }
	@$(RP_REGS_OUT)/check_regs > $(RP_REGS_OUT)/header.txt 2> $(RP_REGS_OUT)/header.log || \
		{ cat $(RP_REGS_OUT)/header.log; \
		echo "FAIL rp_register_header: $$(head -n 1 $(RP_REGS_OUT)/header.log)"; exit 1; }
	@$(RP_REGS_PYTHON) -c "$$RP_REGS_COMPARE" $(RP_REGS_OUT)/header.txt \
		> $(RP_REGS_OUT)/compare.log 2>&1; \
	rc=$$?; grep -E '^mismatch' $(RP_REGS_OUT)/compare.log | head -n 20; \
	result=$$(grep -E '^(PASS|FAIL) rp_register_header' $(RP_REGS_OUT)/compare.log | tail -n 1); \
	if [ $$rc -eq 0 ] && [ "$$result" = "PASS rp_register_header" ]; then \
		echo "$$result"; exit 0; fi; \
	if [ -n "$$result" ]; then echo "$$result"; \
	else tail -n 5 $(RP_REGS_OUT)/compare.log; \
		echo "FAIL rp_register_header: the comparison stopped, see $(RP_REGS_OUT)/compare.log"; fi; \
	exit 1
