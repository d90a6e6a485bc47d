import re
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HEADER = ROOT / "sw" / "jtg_regs.h"

PORT_STRIDE = 0x40
CREDIT_PORT_STRIDE = 0x20
CHANNEL_STRIDE = 4

# name: (address, scope), scope None, "port" or "channel"
SPEC_REGISTERS = {
    "ID": (0x0000, None), "PARAMS": (0x0004, None), "STATUS": (0x0008, None), "CONTROL": (0x000C, None),
    "START_TIME_LO": (0x0010, None), "START_TIME_HI": (0x0014, None),
    "STOP_TIME_LO": (0x0018, None), "STOP_TIME_HI": (0x001C, None),
    "APPLY_TIME_LO": (0x0020, None), "APPLY_TIME_HI": (0x0024, None),
    "SNAP_TIME_LO": (0x0028, None), "SNAP_TIME_HI": (0x002C, None),
    "TIME_LO": (0x0030, None), "TIME_HI": (0x0034, None), "EPOCH": (0x0038, None),
    "RUN_CYCLE_LO": (0x003C, None), "RUN_CYCLE_HI": (0x0040, None),
    "INC_FRAC": (0x0044, None), "INC_INT": (0x0048, None),
    "STEP_LO": (0x004C, None), "STEP_HI": (0x0050, None),
    "ERR": (0x0054, None), "ERR_MASK": (0x0058, None), "IRQ_STATUS": (0x005C, None),
    "TBL_CMD": (0x0060, None), "TBL_INDEX": (0x0064, None), "TBL_DATA": (0x0080, "word"),
    "TX_CORR_LO": (0x0100, "port"), "TX_CORR_HI": (0x0104, "port"),
    "RX_CORR_LO": (0x0108, "port"), "RX_CORR_HI": (0x010C, "port"),
    "HIST_BASE_LO": (0x0110, "port"), "HIST_BASE_HI": (0x0114, "port"),
    "HIST_SHIFT": (0x0118, "port"), "DRAIN_TIME": (0x011C, "port"), "RESYNC": (0x0120, "port"),
    "CREDIT_INIT": (0x0400, "channel"), "CREDIT_COUNT": (0x0600, "channel"), "STARVE_TIMEOUT": (0x0800, "channel"),
}

SPEC_FIELDS = {
    ("STATUS", "INIT_DONE"): 0, ("STATUS", "RUNNING"): 1, ("STATUS", "FLUSHING"): 2,
    ("STATUS", "START_ARMED"): 3, ("STATUS", "STOP_ARMED"): 4, ("STATUS", "APPLY_ARMED"): 5,
    ("STATUS", "SNAP_ARMED"): 6, ("STATUS", "SNAP_BUSY"): 7, ("STATUS", "CLEAR_BUSY"): 8,
    ("STATUS", "TABLE_BUSY"): 9, ("STATUS", "APPLY_BUSY"): 10,
    ("CONTROL", "ARM_START"): 0, ("CONTROL", "ARM_STOP"): 1, ("CONTROL", "ARM_APPLY"): 2,
    ("CONTROL", "ARM_SNAPSHOT"): 3, ("CONTROL", "CLEAR_STATS"): 4, ("CONTROL", "APPLY_STEP"): 5,
    ("TBL_CMD", "WRITE"): 8, ("TBL_CMD", "ERROR"): 30, ("TBL_CMD", "BUSY"): 31,
    ("ERR", "CREDIT_OVERFLOW"): 0, ("ERR", "CREDIT_STARVED"): 1, ("ERR", "SLOW_OVERRUN"): 2,
    ("ERR", "LATE_MERGE"): 3, ("ERR", "SNAP_REFUSED"): 4, ("ERR", "SNAP_DONE"): 5, ("ERR", "TABLE"): 6,
    ("ERR", "HEADER"): 7, ("ERR", "FRAMING"): 8, ("ERR", "CRC"): 9, ("ERR", "STALE"): 10,
}

SPEC_TABLES = {
    "TX_FLOW": 1, "PROFILE": 2, "RX_FLOW": 3, "STATS_LIVE": 4, "STATS_SNAP": 5, "SLIP": 6,
    "HIST_SNAP": 7, "PORT_LIVE": 8, "HIST_LIVE": 9, "PORT_SNAP": 10,
}

RESET_VALUES = {
    "ID": 0x4A54_4701, "STATUS": 0, "CONTROL": 0,
    "START_TIME_LO": 0, "START_TIME_HI": 0, "STOP_TIME_LO": 0, "STOP_TIME_HI": 0,
    "APPLY_TIME_LO": 0, "APPLY_TIME_HI": 0, "SNAP_TIME_LO": 0, "SNAP_TIME_HI": 0,
    "TIME_HI": 0, "EPOCH": 0, "RUN_CYCLE_HI": 0,
    "INC_FRAC": 0xAAAA_AAAB, "INC_INT": 0x0002_9AAA, "STEP_LO": 0, "STEP_HI": 0,
    "ERR": 0, "ERR_MASK": 0, "IRQ_STATUS": 0, "TBL_CMD": 0, "TBL_INDEX": 0,
}

# writable bits of the read-write registers
RW_MASKS = {
    "START_TIME_LO": 0xFFFF_FFFF, "START_TIME_HI": 0xFFFF_FFFF, "STOP_TIME_LO": 0xFFFF_FFFF,
    "STOP_TIME_HI": 0xFFFF_FFFF, "APPLY_TIME_LO": 0xFFFF_FFFF, "APPLY_TIME_HI": 0xFFFF_FFFF,
    "SNAP_TIME_LO": 0xFFFF_FFFF, "SNAP_TIME_HI": 0xFFFF_FFFF, "STEP_LO": 0xFFFF_FFFF,
    "STEP_HI": 0xFFFF_FFFF, "ERR_MASK": 0x7FF, "TBL_INDEX": 0xFFFF,
    "TX_CORR_LO": 0xFFFF_FFFF, "TX_CORR_HI": 0xFFFF_FFFF, "RX_CORR_LO": 0xFFFF_FFFF,
    "RX_CORR_HI": 0xFFFF_FFFF, "HIST_BASE_LO": 0xFFFF_FFFF, "HIST_BASE_HI": 0xFF,
    "HIST_SHIFT": 0x3F, "DRAIN_TIME": 0xFFFF, "CREDIT_INIT": 0xFFF, "STARVE_TIMEOUT": 0xFF_FFFF,
}

_SUFFIX = re.compile(r"(?<=[0-9A-Fa-fx])[uUlL]+\b")
_CAST = re.compile(r"\(\s*(?:const\s+)?(?:unsigned\s+|signed\s+)?(?:u?int(?:8|16|32|64)_t|unsigned|int|long|uintptr_t)\s*\)")
_DEFINE = re.compile(r"^\s*#\s*define\s+(\w+)(\(([^)]*)\))?\s*(.*)$")


def _strip_comments(text: str) -> str:
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def _python_expression(body: str) -> str:
    body = _CAST.sub("", body)
    body = _SUFFIX.sub("", body)
    body = body.replace("&&", " and ").replace("||", " or ")
    body = re.sub(r"!(?!=)", " not ", body)
    return body.strip()


def parse_header_text(text: str) -> dict:
    """Object-like macros to integers and function-like macros to callables."""
    text = _strip_comments(text).replace("\\\n", " ")
    raw = {}
    for line in text.splitlines():
        match = _DEFINE.match(line)
        if match:
            name, _, arguments, body = match.groups()
            raw[name] = ([item.strip() for item in arguments.split(",")] if arguments is not None else None,
                         _python_expression(body))
    values = {}

    def resolve(name, stack=()):
        if name in values:
            return values[name]
        if name not in raw or name in stack:
            raise KeyError(name)
        arguments, body = raw[name]
        if not body:
            return None
        names = set(re.findall(r"\b[A-Za-z_]\w*\b", body)) - set(arguments or []) - {"and", "or", "not"}
        scope = {"__builtins__": {}}
        for other in names:
            scope[other] = resolve(other, stack + (name,))
        if arguments is None:
            value = eval(body, scope)
        else:
            value = eval(f"lambda {', '.join(arguments)}: {body}", scope)
        values[name] = value
        return value

    for name in raw:
        try:
            resolve(name)
        except (KeyError, SyntaxError, TypeError, NameError, ZeroDivisionError):
            pass
    return {name: value for name, value in values.items() if value is not None}


def _normalize(name: str) -> str:
    name = name.upper()
    for prefix in ("JTG_", "REG_", "R_"):
        if name.startswith(prefix):
            name = name[len(prefix):]
    for suffix in ("_OFFSET", "_OFS", "_ADDR", "_ADDRESS", "_REG"):
        if name.endswith(suffix):
            name = name[: -len(suffix)]
    return name


class RegisterMap:
    """Register addresses and fields, from the register header when it exists."""

    def __init__(self, registers: dict, fields: dict, tables: dict, source: str):
        self.registers = registers
        self.fields = fields
        self.tables = tables
        self.source = source

    @classmethod
    def from_spec(cls) -> "RegisterMap":
        registers = {}
        for name, (address, scope) in SPEC_REGISTERS.items():
            registers[name] = cls._spec_function(address, scope)
        return cls(registers, dict(SPEC_FIELDS), dict(SPEC_TABLES), "spec")

    @staticmethod
    def _spec_function(address, scope):
        if scope == "word":
            return lambda index: address + 4 * index
        if scope == "port":
            return lambda port: address + PORT_STRIDE * port
        if scope == "channel":
            return lambda port, channel: address + CREDIT_PORT_STRIDE * port + CHANNEL_STRIDE * channel
        return address

    @classmethod
    def load(cls, path: Path = HEADER) -> "RegisterMap":
        if not path.exists():
            return cls.from_spec()
        return cls.from_header_text(path.read_text(), str(path.name))

    @classmethod
    def from_header_text(cls, text: str, source: str = "header") -> "RegisterMap":
        macros = parse_header_text(text)
        by_normal = {}
        for name, value in macros.items():
            by_normal.setdefault(_normalize(name), []).append((name, value))
        missing = []
        registers = {}
        # header names drop the JTG_ prefix and may carry an _OFFSET or _ADDR suffix
        for name, (address, scope) in SPEC_REGISTERS.items():
            found = cls._find_register(name, scope, by_normal)
            if found is None:
                missing.append(name)
            else:
                registers[name] = found
        if missing:
            raise LookupError(f"{source}: no address for {', '.join(missing)}")
        fields = {}
        for (register, field), bit in SPEC_FIELDS.items():
            fields[(register, field)] = cls._find_field(register, field, by_normal, None)
        tables = {}
        for table, code in SPEC_TABLES.items():
            tables[table] = cls._find_table(table, by_normal, None)
        absent = [".".join(key) for key, value in fields.items() if value is None]
        absent += [name for name, value in tables.items() if value is None]
        if absent:
            raise LookupError(f"{source}: no definition for {', '.join(absent)}")
        return cls(registers, fields, tables, source)

    @staticmethod
    def _find_register(name, scope, by_normal):
        candidates = by_normal.get(name, [])
        if scope == "word":
            candidates = candidates + by_normal.get(name + "0", []) + by_normal.get(name + "_0", [])
        for _, value in candidates:
            if scope is None and isinstance(value, int):
                return value
            if scope in ("word", "port") and callable(value):
                return value
            if scope == "channel" and callable(value):
                return value
        # a base address with a stride macro
        for _, value in candidates:
            if not isinstance(value, int):
                continue
            if scope == "word":
                return lambda index, base=value: base + 4 * index
            strides = {key: entries[0][1] for key, entries in by_normal.items() if "STRIDE" in key}
            port_stride = next((v for k, v in strides.items() if "PORT" in k and isinstance(v, int)
                                and (("CREDIT" in k) == (scope == "channel"))), None)
            if scope == "port" and port_stride:
                return lambda port, base=value, stride=port_stride: base + stride * port
            channel_stride = next((v for k, v in strides.items() if ("CH" in k) and isinstance(v, int)), CHANNEL_STRIDE)
            if scope == "channel" and port_stride:
                return lambda port, channel, base=value, p=port_stride, c=channel_stride: base + p * port + c * channel
        return None

    @staticmethod
    def _find_field(register, field, by_normal, default):
        stem = f"{register}_{field}"
        for suffix, convert in (("_BIT", int), ("_SHIFT", int), ("_POS", int), ("_LSB", int), ("", None), ("_MASK", None)):
            for _, value in by_normal.get(stem + suffix, []):
                if not isinstance(value, int):
                    continue
                if convert is int:
                    return value
                if value and value & (value - 1) == 0:
                    return value.bit_length() - 1
        return default

    @staticmethod
    def _find_table(table, by_normal, default):
        for key in ("TABLE_" + table, "TBL_" + table, table + "_TABLE"):
            for _, value in by_normal.get(key, []):
                if isinstance(value, int):
                    return value
        return default

    def address(self, name: str, index: int = None, port: int = None, channel: int = None) -> int:
        entry = self.registers[name]
        if not callable(entry):
            return entry
        if name == "TBL_DATA":
            return entry(index)
        if channel is not None:
            return entry(port, channel)
        return entry(port)

    def bit(self, register: str, field: str) -> int:
        return self.fields[(register, field)]

    def mask(self, register: str, field: str) -> int:
        return 1 << self.fields[(register, field)]

    def table(self, name: str) -> int:
        return self.tables[name]

    def differences_from_spec(self, num_ports: int = 8):
        """(name, header address, spec address) for every disagreement."""
        spec = RegisterMap.from_spec()
        found = []
        for name, (_, scope) in SPEC_REGISTERS.items():
            if scope is None:
                points = [{}]
            elif scope == "word":
                points = [dict(index=i) for i in range(16)]
            elif scope == "port":
                points = [dict(port=p) for p in range(num_ports)]
            else:
                points = [dict(port=p, channel=c) for p in range(num_ports) for c in range(8)]
            for point in points:
                mine, theirs = self.address(name, **point), spec.address(name, **point)
                if mine != theirs:
                    found.append((name, point, mine, theirs))
        for key, bit in SPEC_FIELDS.items():
            if self.fields[key] != bit:
                found.append((".".join(key), {}, self.fields[key], bit))
        for name, code in SPEC_TABLES.items():
            if self.tables[name] != code:
                found.append((name, {}, self.tables[name], code))
        return found
