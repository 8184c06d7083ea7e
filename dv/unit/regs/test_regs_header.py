"""Register header against the shared package: offsets, encodings and field widths."""

import math
import re
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
PKG = ROOT / "rtl" / "pkg" / "scn_pkg.sv"
HEADER = ROOT / "sw" / "include" / "scn_regs.h"

REG_LINE = re.compile(r"^\s*localparam logic \[ApbAddrW-1:0\] (Reg\w+) = 12'h([0-9a-fA-F_]+);\s*(//.*)?$")
SIZED = re.compile(r"(\d+)'([dhb])([0-9a-fA-F_]+)")
DEFINE_VALUE = re.compile(r"^#define (SCN_\w+) (0x[0-9a-f]+|\d+)(u|ull)$")
DEFINE_MACRO = re.compile(r"^#define (SCN_\w+)\((\w+(?:, \w+)*)\) (.+)$")
COMMENT = re.compile(r"^/\* (?:(?!\*/).)* \*/$")


def snake(name):
    return re.sub(r"(?<!^)(?=[A-Z])", "_", name).upper()


# PACKAGE


def sized_value(match):
    radix = {"d": 10, "h": 16, "b": 2}[match.group(2)]
    return str(int(match.group(3).replace("_", ""), radix))


def evaluate(expression, params):
    text = SIZED.sub(sized_value, expression)
    text = text.replace("$clog2", "clog2")
    text = re.sub(r"(?<=\s)/(?=\s)", "//", text)
    if not re.fullmatch(r"[\w\s+\-*/()]*", text):
        raise ValueError(f"cannot evaluate {expression!r}")
    names = dict(params)
    names["clog2"] = lambda value: math.ceil(math.log2(value)) if value > 1 else 0
    return int(eval(text, {"__builtins__": {}}, names))  # only names, integers and + - * // ( )


def package_text():
    lines = []
    skipping = False
    for line in PKG.read_text().splitlines():
        stripped = line.strip()

        # The default size is the `else branch
        if stripped.startswith("`ifdef"):
            skipping = True
            continue
        if stripped.startswith("`else"):
            skipping = False
            continue
        if stripped.startswith("`endif"):
            continue
        if not skipping:
            lines.append(re.sub(r"//.*", "", line))
    return "\n".join(lines)


def package():
    text = package_text()

    # Register offsets, one strict form per line
    registers = {}
    for number, line in enumerate(PKG.read_text().splitlines(), 1):
        if re.search(r"\blocalparam\b.*\bReg[A-Z]\w*\s*=", line):
            match = REG_LINE.match(line)
            if not match:
                raise AssertionError(f"scn_pkg.sv line {number}: cannot parse register offset: {line.strip()}")
            registers[match.group(1)] = int(match.group(2).replace("_", ""), 16)
    if not registers:
        raise AssertionError("scn_pkg.sv: no register offsets found")

    # Every localparam must evaluate
    params = {}
    for match in re.finditer(r"\blocalparam\b(.*?);", text, re.S):
        body = " ".join(match.group(1).split())
        declaration = re.fullmatch(r"(?:int unsigned|int|logic(?: \[[^\]]*\])?) (\w+) = (.+)", body)
        if not declaration:
            raise AssertionError(f"scn_pkg.sv: cannot parse localparam: {body}")
        params[declaration.group(1)] = evaluate(declaration.group(2), params)

    # Enums
    enums = {}
    for match in re.finditer(r"typedef enum logic(?: \[([^\]]*)\])? \{(.*?)\} (\w+);", text, re.S):
        high = evaluate(match.group(1).split(":")[0], params) if match.group(1) else 0
        members = {}
        for item in match.group(2).split(","):
            item = item.strip()
            member = re.fullmatch(r"(\w+)\s*=\s*(\d+'[dhb][0-9a-fA-F_]+)", item)
            if not member:
                raise AssertionError(f"scn_pkg.sv: cannot parse enum member {item!r} of {match.group(3)}")
            members[member.group(1)] = int(SIZED.sub(sized_value, member.group(2)))
        enums[match.group(3)] = (high + 1, members)
    if text.count("typedef enum") != len(enums):
        raise AssertionError("scn_pkg.sv: an enum declaration did not parse")

    # Packed structs of plain logic fields, least significant field last
    structs = {}
    for match in re.finditer(r"typedef struct packed \{(.*?)\} (\w+);", text, re.S):
        fields = []
        parsable = True
        for item in match.group(1).split(";"):
            item = " ".join(item.split())
            if not item:
                continue
            field = re.fullmatch(r"logic(?: signed)?(?: \[(.+):0\])? (\w+)", item)
            if not field:
                parsable = False
                break
            width = evaluate(field.group(1), params) + 1 if field.group(1) else 1
            fields.append((field.group(2), width))
        if parsable:
            position = 0
            layout = {}
            for name, width in reversed(fields):
                layout[name] = (position, width)
                position += width
            structs[match.group(2)] = layout
    return registers, params, enums, structs


# HEADER


def header():
    values = {}
    macros = {}
    for number, line in enumerate(HEADER.read_text().splitlines(), 1):
        if not line.strip() or COMMENT.match(line):
            continue
        if line in ("#ifndef SCN_REGS_H", "#define SCN_REGS_H", "#endif"):
            continue
        match = DEFINE_VALUE.match(line)
        if match:
            if match.group(1) in values:
                raise AssertionError(f"scn_regs.h line {number}: {match.group(1)} defined twice")
            values[match.group(1)] = int(match.group(2), 0)
            continue
        match = DEFINE_MACRO.match(line)
        if match:
            macros[match.group(1)] = ([name.strip() for name in match.group(2).split(",")], match.group(3))
            continue
        raise AssertionError(f"scn_regs.h line {number}: cannot parse: {line}")
    return values, macros


def expand(macro, arguments, values):
    names, body = macro
    text = body
    for name, argument in zip(names, arguments):
        text = re.sub(rf"\b{name}\b", str(argument), text)
    text = re.sub(r"\b(SCN_\w+)\b", lambda match: str(values[match.group(1)]), text)
    if not re.fullmatch(r"[\d\s+*()]*", text):
        raise AssertionError(f"scn_regs.h: cannot evaluate macro body {body}")
    return int(eval(text, {"__builtins__": {}}, {}))  # digits, + * ( ) only


@pytest.fixture(scope="module")
def sources():
    return package(), header()


def field(values, prefix):
    shift = values[f"{prefix}_SHIFT"]
    mask = values[f"{prefix}_MASK"]
    return shift, mask


def width_of(mask, shift):
    run = mask >> shift
    assert run and (run & (run + 1)) == 0, "mask is not one contiguous run"
    assert mask & ((1 << shift) - 1) == 0, "mask starts below its shift"
    return run.bit_length()


def test_register_offsets(sources):
    (registers, params, _, _), (values, _) = sources
    for name, offset in registers.items():
        define = "SCN_REG_" + snake(name[3:])
        assert define in values, f"{define} missing for {name}"
        assert values[define] == offset, f"{define} = {values[define]:#x}, package has {offset:#x}"
    package_names = {"SCN_REG_" + snake(name[3:]) for name in registers}
    extra = [name for name in values if name.startswith("SCN_REG_") and name not in package_names]
    assert not extra, f"offsets in the header that the package lacks: {extra}"
    assert values["SCN_ID_VALUE"] == params["IdValue"]
    assert values["SCN_ERR_CLASS_STRIDE"] == params["ErrClassStride"]


def test_error_class_registers(sources):
    (registers, params, _, _), (values, macros) = sources
    words = ["SCN_ERR_COUNT_OFFSET", "SCN_ERR_ADDR_LO_OFFSET", "SCN_ERR_ADDR_HI_OFFSET", "SCN_ERR_SOURCE_OFFSET"]
    assert [values[word] for word in words] == [0, 4, 8, 12]
    for cls in range(params["NumErrClasses"]):
        for word in words:
            expected = registers["RegErrClassBase"] + cls * params["ErrClassStride"] + values[word]
            assert expand(macros["SCN_REG_ERR_CLASS"], [cls, values[word]], values) == expected


def test_encodings(sources):
    (_, params, enums, _), (values, _) = sources
    prefixes = {"err_class_e": ("Err", "SCN_ERR_"), "line_state_e": ("St", "SCN_STATE_"),
                "region_kind_e": ("Kind", "SCN_KIND_")}
    for enum, (strip, prefix) in prefixes.items():
        assert enum in enums, f"{enum} not found in the package"
        for member, value in enums[enum][1].items():
            define = prefix + snake(member[len(strip):])
            assert values.get(define) == value, f"{define} should be {value}"
    assert values["SCN_NUM_ERR_CLASSES"] == params["NumErrClasses"] == len(enums["err_class_e"][1])


def test_field_widths(sources):
    (_, params, enums, structs), (values, _) = sources
    expected = {
        "SCN_TILE_ID": (0, params["TileW"]),
        "SCN_ART_INDEX_ENTRY": (0, params["RegionIdxW"]),
        "SCN_ART_BASE_LO_ADDR": (params["RegionMinLog2"], 32 - params["RegionMinLog2"]),
        "SCN_ART_BASE_HI_ADDR": (0, params["PaddrW"] - 32),
        "SCN_ART_CONTROL_VALID": (None, 1),
        "SCN_ART_CONTROL_KIND": (None, enums["region_kind_e"][0]),
        "SCN_ART_CONTROL_SIZE_LOG2": (None, params["SizeLog2W"]),
        "SCN_ART_CONTROL_WAY": (None, params["WayW"]),
        "SCN_ART_CONTROL_OWNER": (None, params["DomainW"]),
        "SCN_RECONF_CONTROL_INDEX": (None, params["RegionIdxW"]),
        "SCN_MAINT_CONTROL_WAY": (None, params["WayW"]),
        "SCN_MAINT_ADDR_HI_ADDR": (0, params["PaddrW"] - 32),
        "SCN_ERR_STATUS_CLASSES": (0, params["NumErrClasses"]),
        "SCN_ERR_IRQ_ENABLE_CLASSES": (0, params["NumErrClasses"]),
        "SCN_ERR_FIRST_CLASS_CLASS": (0, enums["err_class_e"][0]),
        "SCN_INCARNATION_VALUE": (0, params["IncarnationW"]),
        "SCN_INC_TABLE_INDEX_TILE": (0, params["TileW"]),
        "SCN_INC_TABLE_DATA_VALUE": (0, params["IncarnationW"]),
        "SCN_MEMORY_TILE_TILE": (0, params["TileW"]),
        "SCN_ERR_ADDR_HI_ADDR": (0, params["PaddrW"] - 32),
        "SCN_ERR_SOURCE_DOMAIN": (0, params["DomainW"]),
        "SCN_ERR_SOURCE_TILE": (params["DomainW"], params["TileW"]),
        "SCN_ERR_SOURCE_REQUESTER": (params["DomainW"] + params["TileW"], enums["requester_e"][0]),
        "SCN_ERR_SOURCE_SCRUB": (params["ErrScrubBit"], 1),
        "SCN_CTRL_STATE": (0, params["StateW"]),
        "SCN_CTRL_QUEUE_SIZE": (params["StateW"], params["QueueSizeCodeW"]),
        "SCN_META_STATE": (params["TagW"], params["StateW"]),
        "SCN_META_COMMAND_FLAGS": (0, params["CommandArgs"]),
        "SCN_META_COUNTER_SLOT": structs["counter_meta_t"]["slot"],
        "SCN_META_COUNTER_STICKY_ERROR": structs["counter_meta_t"]["sticky_error"],
        "SCN_META_QUEUE_HEAD": structs["queue_meta_t"]["head"],
        "SCN_META_QUEUE_COUNT": structs["queue_meta_t"]["count"],
        "SCN_META_QUEUE_SIZE_CODE": structs["queue_meta_t"]["size_code"],
        "SCN_ADDR_TILE": (params["TileLsb"], params["TileW"]),
        "SCN_SCRUB_CONTROL_INTERVAL": (None, params["ScrubIntervalW"]),
    }
    for prefix, (shift, width) in expected.items():
        got_shift, mask = field(values, prefix)
        if shift is not None:
            assert got_shift == shift, f"{prefix}_SHIFT = {got_shift}, expected {shift}"
        assert width_of(mask, got_shift) == width, f"{prefix} is not {width} bits wide"
    assert params["ErrSourceW"] == 1 + params["DomainW"] + params["TileW"] + enums["requester_e"][0]
    assert params["ErrScrubBit"] == params["ErrSourceW"] - 1
    assert values["SCN_SCRUB_INTERVAL_RESET"] == params["ScrubIntervalReset"]
    assert values["SCN_ERR_SOURCE_SCRUB"] == params["ScrubSource"]


def test_fields_are_consistent(sources):
    (registers, _, _, _), (values, _) = sources
    shifts = [name[: -len("_SHIFT")] for name in values if name.endswith("_SHIFT")]
    register_names = sorted((snake(name[3:]) for name in registers), key=len, reverse=True)
    used = {}
    for prefix in shifts:
        assert f"{prefix}_MASK" in values, f"{prefix}_MASK missing"
        shift, mask = field(values, prefix)
        width_of(mask, shift)
        if prefix.startswith("SCN_ADDR_"):
            continue
        assert mask < (1 << 32), f"{prefix} does not fit 32 bits"
        owner = next((name for name in register_names if prefix.startswith(f"SCN_{name}_")), None)
        if owner is None:
            continue
        overlap = used.get(owner, 0) & mask
        assert not overlap, f"{prefix} overlaps another field of {owner}"
        used[owner] = used.get(owner, 0) | mask


def test_address_map_and_words(sources):
    (_, params, _, _), (values, _) = sources
    assert values["SCN_ADDR_TILE_WINDOW_SHIFT"] == params["TileBit"]
    assert values["SCN_ADDR_ALIAS_SHIFT"] == params["AliasBit"]
    assert values["SCN_LINE_BYTES"] == params["LineBytes"]
    assert values["SCN_ROW_BYTES"] == params["RowBytes"]
    words = [name for name in params if re.fullmatch(r"(Cmd|Counter|Queue)\w+Word", name)]
    assert len(words) == 12
    for name in words:
        define = "SCN_" + snake(name)
        assert values.get(define) == params[name], f"{define} should be {params[name]}"
