# Fault operators for mutation runs

import re

# Operator names in their fixed order
OPERATORS = [
    "invert_condition",
    "swap_and_or",
    "swap_eq_ne",
    "relation_boundary",
    "constant_off_by_one",
    "drop_term",
    "reset_value",
    "stuck_enable",
    "next_state",
    "swap_add_sub",
]

# Name parts that mark a handshake, enable or state signal
CONTROL_WORDS = {
    "valid", "ready", "vld", "rdy", "en", "enable", "state", "busy", "done", "pop", "push",
    "gnt", "grant", "req", "take", "full", "empty", "avail", "hit", "miss", "stall", "issue",
    "fire", "accept", "ack", "start", "sel", "last", "flush", "lock", "hold", "wait", "kill",
    "clear", "set", "we", "wr", "rd", "go", "allow", "idle", "refuse", "error", "err", "match",
    "room", "stop", "block", "pending", "active", "turn", "load", "write", "read", "retire",
    "drop", "poison", "skip", "seen", "ok", "win", "wake", "mask", "grant", "owner",
}

ENABLE_WORDS = {
    "valid", "ready", "en", "enable", "pop", "push", "gnt", "grant", "take", "issue", "fire",
    "accept", "ack", "start", "load", "write", "we", "wake", "go", "allow", "clear", "set",
}

# Name parts that mark a datapath value, ahead of the words above
DATA_WORDS = {
    "count", "cnt", "addr", "data", "ptr", "index", "idx", "chunk", "line", "offset", "len",
    "size", "id", "tag", "pos", "base", "total", "delta", "left", "need", "code", "strb", "beat",
    "word", "bytes", "value", "sum", "head", "tail", "gen", "epoch", "slot", "page", "entry",
    "granule", "field", "payload", "resp", "burst", "user", "prot", "qos", "cache", "lane",
}

SUFFIXES = ("_r", "_nxt", "_q", "_d")

DECLARATION = re.compile(
    r"^\s*(logic|wire|reg|bit|int|integer|genvar|input|output|inout|localparam|parameter|"
    r"typedef|import|module|endmodule|function|endfunction|task|endtask|automatic|const|"
    r"unsigned|signed|byte|shortint|longint)\b"
    r"|^\s*\w+(::\w+)?\s+(\[[^\]]*\]\s*)*\w+\s*(\[[^\]]*\]\s*)*(=.*)?;\s*$"
    r"|^\s*\w+(::\w+)?\s+(\[[^\]]*\]\s*)*\w+\s*(\[[^\]]*\]\s*)*,\s*$"
)
SKIP = re.compile(
    r"\b(assert|assume|cover|property|endproperty|sequence|endsequence|disable|initial|final)\b"
    r"|\$(display|error|fatal|warning|info|write|finish|stop)\b"
    r"|^\s*(for|foreach|while|repeat|case|casez|unique|priority|default|return)\b"
    r"|^\s*\.\w+\s*\("
)
IF_START = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\(")
ASSIGN_START = re.compile(
    r"^\s*(?P<kw>assign\s+)?(?P<lhs>[A-Za-z_]\w*(\s*(\.\w+|\[[^\]=]*\]))*)\s*(?P<op><=|=)(?!=)\s*"
)
SIZED = re.compile(r"(?<![\w'])(\d+)'([sS]?)([dDhHbBoO])([0-9a-fA-F_]+)\b")
BARE = re.compile(r"(?<![\w'.$])(\d+)(?![\w'.])")


def base_name(lhs):
    name = re.split(r"[.\[\s]", lhs.strip())[0]
    for suffix in SUFFIXES:
        if name.endswith(suffix):
            return name[: -len(suffix)]
    return name


def name_words(lhs):
    return set(base_name(lhs).split("_"))


def is_control_name(lhs):
    words = name_words(lhs)
    return not (words & DATA_WORDS) and bool(words & CONTROL_WORDS)


def is_enable_name(lhs):
    words = name_words(lhs)
    return not (words & DATA_WORDS) and bool(words & ENABLE_WORDS)


def match_paren(text, open_pos):
    depth = 0
    for pos in range(open_pos, len(text)):
        if text[pos] == "(":
            depth += 1
        elif text[pos] == ")":
            depth -= 1
            if depth == 0:
                return pos
    return -1


def paren_balance(text):
    return text.count("(") - text.count(")")


def masked(text, start, end):
    """Mark the region characters that sit inside brackets or replication braces."""
    inside = [False] * len(text)
    depth = 0
    for pos in range(start, end):
        char = text[pos]
        if char == "[":
            depth += 1
        if depth > 0:
            inside[pos] = True
        if char == "]" and depth > 0:
            depth -= 1
    # Replication counts and cast widths
    for found in re.finditer(r"(?=(\{\s*(\([^{}]*?\)|\w+)\s*\{))", text[start:end]):
        for pos in range(start + found.start(1), start + found.end(1)):
            inside[pos] = True
    for found in re.finditer(r"\w+\s*'\(|\(\w[\w\s+\-*]*\)\s*'\(", text[start:end]):
        for pos in range(start + found.start(), start + found.end()):
            inside[pos] = True
    return inside


def sites(pattern, text, regions, skip_masked=True):
    """Yield (start, end) of pattern hits that lie inside a region."""
    for start, end in regions:
        inside = masked(text, start, end) if skip_masked else None
        for found in re.finditer(pattern, text[start:end]):
            first = start + found.start()
            last = start + found.end()
            if inside and any(inside[first:last]):
                continue
            yield first, last


def replace(text, first, last, new):
    return text[:first] + new + text[last:]


# Operators: each returns a list of mutated lines
def op_invert_condition(text, info):
    out = []
    if info.get("cond_span"):
        first, last = info["cond_span"]
        body = text[first + 1 : last]
        out.append(text[: first + 1] + "!(" + body + ")" + text[last:])
    elif info.get("lhs") and is_control_name(info["lhs"]) and info.get("whole_rhs"):
        first, last = info["whole_rhs"]
        body = text[first:last]
        words = name_words(info["lhs"])
        boolean = re.search(r"&&|\|\||==|!=|<|>|!", body) or (
            re.fullmatch(r"\s*\w+\s*", body) and is_control_name(body))
        if "?" not in body and not words & {"state", "kind"} and boolean:
            out.append(replace(text, first, last, "!(" + body + ")"))
    return out


def op_swap_and_or(text, info):
    swap = {"&&": "||", "||": "&&"}
    return [replace(text, a, b, swap[text[a:b]]) for a, b in sites(r"&&|\|\|", text, info["regions"])]


def op_swap_eq_ne(text, info):
    out = []
    for a, b in sites(r"(?<![=!<>])(==|!=)(?!=)", text, info["regions"]):
        out.append(replace(text, a, b, "!=" if text[a:b] == "==" else "=="))
    return out


def op_relation_boundary(text, info):
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    out = []
    for a, b in sites(r"(?<![<>=!\-])(<=|>=|<|>)(?![<>=])", text, info["regions"]):
        if text[a:b] in (">", ">=") and a > 0 and text[a - 1] == "-":
            continue
        out.append(replace(text, a, b, swap[text[a:b]]))
    return out


def bump(value, width):
    limit = 1 << width if width else None
    if limit is not None and value + 1 >= limit:
        return value - 1
    return value + 1


def op_constant_off_by_one(text, info):
    out = []
    for a, b in sites(SIZED.pattern, text, info["regions"]):
        found = SIZED.match(text, a)
        width = int(found.group(1))
        radix = found.group(3).lower()
        digits = found.group(4).replace("_", "")
        base = {"d": 10, "h": 16, "b": 2, "o": 8}[radix]
        try:
            value = int(digits, base)
        except ValueError:
            continue
        new_value = bump(value, width)
        if new_value < 0:
            continue
        formatted = {"d": str, "h": lambda v: format(v, "X"), "b": lambda v: format(v, "b"),
                     "o": lambda v: format(v, "o")}[radix](new_value)
        out.append(replace(text, a, found.end(), f"{width}'{found.group(2)}{found.group(3)}{formatted}"))
    for a, b in sites(BARE.pattern, text, info["regions"]):
        value = int(text[a:b])
        out.append(replace(text, a, b, str(value + 1)))
    return out


OPERAND = r"!?~?\s*(?:\w+(?:'\w+)?(?:::\w+)?(?:\s*(?:\.\w+|\[[^\[\]]*\]))*|'[01])"


def op_drop_term(text, info):
    out = []
    for start, end in info["regions"]:
        segment = text[start:end]
        inside = masked(text, start, end)
        for found in re.finditer(r"\s*(&&|\|\||(?<![+\-:'])\+(?![+:=])|(?<![+\-:'])-(?![\-:=>]))\s*", segment):
            op_first = start + found.start()
            after = start + found.end()
            if inside[start + found.start(1)]:
                continue
            before = text[:op_first].rstrip()
            if not before or not re.search(r"[\w)\]']$", before):
                continue
            if before.endswith("assign") or re.search(r"(<=|=)$", before):
                continue
            # Operand after the operator, simple or parenthesized
            if after < len(text) and text[after] == "(":
                close = match_paren(text, after)
                if close < 0 or close >= end:
                    continue
                term_end = close + 1
            elif after < len(text) and text[after] == "!" and after + 1 < len(text) and text[after + 1] == "(":
                close = match_paren(text, after + 1)
                if close < 0 or close >= end:
                    continue
                term_end = close + 1
            else:
                term = re.match(OPERAND, text[after:end])
                if not term or not term.group(0).strip():
                    continue
                term_end = after + term.end()
            # Keep casts and width prefixes whole, and drop only a whole operand
            if term_end < len(text) and text[term_end] in "'(":
                continue
            follow = text[term_end:end].lstrip()
            logical = found.group(1) in ("&&", "||")
            ends = ("", ")", ";", "&&", "||", "?", ":", ",", "}") if logical else \
                ("", ")", ";", "&&", "||", "?", ":", ",", "}", "+", "-", "==", "!=", "<", ">")
            if not any(follow.startswith(mark) for mark in ends if mark) and follow != "":
                continue
            if follow.startswith(("<<", ">>")):
                continue
            new = text[:op_first] + text[term_end:]
            if new.strip() != text.strip():
                out.append(new)
    return out


def op_reset_value(text, info):
    if not info.get("in_reset") or not info.get("whole_rhs"):
        return []
    first, last = info["whole_rhs"]
    value = text[first:last].strip()
    flips = {"'0": "'1", "'1": "'0", "1'b0": "1'b1", "1'b1": "1'b0"}
    if value in flips:
        return [replace(text, first, last, flips[value])]
    found = SIZED.fullmatch(value)
    if found and found.group(3).lower() == "d":
        width = int(found.group(1))
        return [replace(text, first, last, f"{width}'d{bump(int(found.group(4)), width)}")]
    return []


def op_stuck_enable(text, info):
    if not info.get("whole_rhs") or not info.get("lhs") or info.get("in_reset"):
        return []
    if not is_enable_name(info["lhs"]):
        return []
    first, last = info["whole_rhs"]
    value = text[first:last].strip()
    if value in ("'0", "1'b0", "'1", "1'b1"):
        return []
    return [replace(text, first, last, "'0")]


def op_next_state(text, info):
    out = []
    states = info.get("states", {})
    for start, end in info["regions"]:
        for found in re.finditer(r"\b[A-Z][A-Z0-9_]*\b", text[start:end]):
            name = found.group(0)
            if name not in states:
                continue
            members = states[name]
            other = members[(members.index(name) + 1) % len(members)]
            out.append(replace(text, start + found.start(), start + found.end(), other))
    return out


def op_swap_add_sub(text, info):
    out = []
    for start, end in info["regions"]:
        inside = masked(text, start, end)
        for found in re.finditer(r"(?<=[\w)\]'])\s*([+-])(?![+\-:=>])", text[start:end]):
            pos = start + found.start(1)
            if inside[pos]:
                continue
            before = text[:pos].rstrip()
            if before.endswith("assign") or re.search(r"(<=|=)$", before):
                continue
            out.append(replace(text, pos, pos + 1, "-" if text[pos] == "+" else "+"))
    return out


APPLY = {
    "invert_condition": op_invert_condition,
    "swap_and_or": op_swap_and_or,
    "swap_eq_ne": op_swap_eq_ne,
    "relation_boundary": op_relation_boundary,
    "constant_off_by_one": op_constant_off_by_one,
    "drop_term": op_drop_term,
    "reset_value": op_reset_value,
    "stuck_enable": op_stuck_enable,
    "next_state": op_next_state,
    "swap_add_sub": op_swap_add_sub,
}


def enum_states(lines):
    """Collect the members of each enum type in a file, keyed by member."""
    states = {}
    text = "\n".join(lines)
    for found in re.finditer(r"typedef\s+enum\b[^{]*\{([^}]*)\}", text):
        members = [re.split(r"[\s=]", m.strip())[0] for m in found.group(1).split(",")]
        members = [m for m in members if m]
        if len(members) > 1:
            for member in members:
                states[member] = members
    return states


def strip_comment(line):
    pos = line.find("//")
    return line if pos < 0 else line[:pos].rstrip()


def scan(lines):
    """Yield (line_number, info) for every line whose text can carry a fault."""
    states = enum_states(lines)
    in_header = False
    in_block_comment = False
    in_typedef = False
    skip_depth = 0
    cont_kind = None
    cont_balance = 0
    cont_lhs = None
    reset_depth = 0

    for number, raw in enumerate(lines, start=1):
        line = raw.rstrip("\n")
        if in_block_comment:
            if "*/" in line:
                in_block_comment = False
            continue
        if line.strip().startswith("/*"):
            in_block_comment = "*/" not in line
            continue
        code = strip_comment(line)
        stripped = code.strip()

        # Simulation-only blocks hold assertions and models
        if re.match(r"^\s*`(ifndef|ifdef)\b", code):
            skip_depth += 1
            continue
        if skip_depth:
            if re.match(r"^\s*`endif\b", code):
                skip_depth -= 1
            continue
        if re.match(r"^\s*module\b", code):
            in_header = True
        if in_header:
            if re.match(r"^\s*\);", code):
                in_header = False
            continue
        if in_typedef:
            if "}" in code:
                in_typedef = False
            continue
        if re.match(r"^\s*typedef\b", code) and "{" in code and "}" not in code:
            in_typedef = True
            continue
        if not stripped:
            continue

        # Reset branch of a clocked block, ended by its own matching end
        if reset_depth:
            for token in re.findall(r"\b(begin|end)\b", code):
                reset_depth += 1 if token == "begin" else -1
                if reset_depth == 0:
                    break
        if re.search(r"\bif\s*\(\s*!\s*i_\w*rst\w*_n\s*\)", code):
            reset_depth = 1 if re.search(r"\bbegin\s*$", code) else 0
            continue
        in_reset = reset_depth > 0

        info = {"regions": [], "states": states, "in_reset": in_reset}

        # Continuation of an earlier statement
        if cont_kind:
            info["control"] = cont_kind == "control"
            info["regions"] = [(len(code) - len(code.lstrip()), len(code.rstrip(";").rstrip()))]
            if cont_balance:
                close = None
                balance = cont_balance
                for pos, char in enumerate(code):
                    balance += (char == "(") - (char == ")")
                    if balance == 0:
                        close = pos
                        break
                cont_balance = balance
                if close is not None:
                    cont_kind = None
                    info["regions"] = [(len(code) - len(code.lstrip()), close)]
            elif code.rstrip().endswith(";"):
                cont_kind = None
            info["lhs"] = cont_lhs
            info["text"] = code
            if not SKIP.search(code):
                yield number, info
            continue

        if DECLARATION.search(code) or SKIP.search(code):
            continue

        # Condition lines
        found_if = IF_START.match(code)
        if found_if:
            open_pos = code.index("(", found_if.start() + found_if.group(0).rindex("if"))
            close = match_paren(code, open_pos)
            info["control"] = True
            if close < 0:
                info["regions"] = [(open_pos + 1, len(code))]
                cont_kind = "control"
                cont_balance = paren_balance(code[open_pos:])
                cont_lhs = None
            else:
                info["regions"] = [(open_pos + 1, close)]
                info["cond_span"] = (open_pos, close)
                rest = code[close + 1 :]
                assign = ASSIGN_START.match(rest)
                if assign and rest.rstrip().endswith(";"):
                    offset = close + 1
                    rhs_start = offset + assign.end()
                    rhs_end = offset + len(rest.rstrip()) - 1
                    info["regions"].append((rhs_start, rhs_end))
                    info["lhs"] = assign.group("lhs")
            info["text"] = code
            yield number, info
            continue

        # Assignments
        assign = ASSIGN_START.match(code)
        if assign and not re.match(r"^\s*(begin|end|else)\b", code):
            lhs = assign.group("lhs")
            rhs_start = assign.end()
            complete = code.rstrip().endswith(";")
            rhs_end = len(code.rstrip()) - (1 if complete else 0)
            info["lhs"] = lhs
            info["regions"] = [(rhs_start, rhs_end)]
            if complete:
                info["whole_rhs"] = (rhs_start, rhs_end)
            rhs = code[rhs_start:rhs_end]
            info["control"] = (
                is_control_name(lhs)
                or (bool(re.search(r"&&|\|\||==|!=", rhs)) and "?" not in rhs)
            )
            if not complete:
                cont_kind = "control" if info["control"] else "data"
                cont_balance = 0
                cont_lhs = lhs
            info["text"] = code
            yield number, info


def mutations(text, info):
    """Return {operator: [mutated lines]} for the operators that apply."""
    result = {}
    for name in OPERATORS:
        variants = []
        for variant in APPLY[name](text, info):
            if variant != text and variant not in variants:
                variants.append(variant)
        if variants:
            result[name] = variants
    return result
