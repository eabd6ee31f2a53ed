import re

PARAMETER = re.compile(r"parameter\s+(?:logic\s*\[[^\]]*\]|int unsigned)\s+(\w+)\s*=\s*([^;]+);")


def sv_constants(*paths):
    """Plain and based numeric parameters of the SystemVerilog files, by name."""
    values = {}
    for path in paths:
        for name, value in PARAMETER.findall(path.read_text()):
            value = value.strip()
            based = re.fullmatch(r"\d*'([hdb])([0-9A-Fa-f_]+)", value)
            if based:
                base = {"h": 16, "d": 10, "b": 2}[based.group(1)]
                values[name] = int(based.group(2).replace("_", ""), base)
            elif re.fullmatch(r"\d+", value):
                values[name] = int(value)
    return values
