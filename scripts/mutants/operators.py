import re

TOKEN = re.compile(
    r"""
    (?P<space>\s+)
  | (?P<string>"(?:\\.|[^"\\])*")
  | (?P<number>(?:\d[\d_]*)?'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|'[01xXzZ]|\d[\d_]*(?:\.\d+)?)
  | (?P<ident>[A-Za-z_$][A-Za-z0-9_$]*)
  | (?P<op>\|->|\|=>|<<<=|>>>=|===|!==|==\?|!=\?|<<<|>>>|<<=|>>=|<->|->|<=|>=|==|!=|&&|\|\|
       |<<|>>|\+\+|--|\+=|-=|\+:|-:|::|~&|~\||~\^|\^~|\*\*|[-+*/%<>=!~&|^?:;,.(){}\[\]#@'`])
  | (?P<other>.)
""",
    re.VERBOSE,
)

ASSIGN_OPS = {"=", "<=", "+=", "-=", "<<=", ">>=", "<<<=", ">>>="}
OPEN = {"(": ")", "[": "]", "{": "}"}
CLOSE = {")", "]", "}"}


class Token:
    def __init__(self, kind, text, start):
        self.kind = kind
        self.text = text
        self.start = start
        self.end = start + len(text)
        self.bracket = 0  # square-bracket depth


def tokenize(code):
    tokens = []
    pos = 0
    while pos < len(code):
        match = TOKEN.match(code, pos)
        if match.lastgroup != "space":
            tokens.append(Token(match.lastgroup, match.group(), pos))
        pos = match.end()
    depth = 0
    for token in tokens:
        if token.text == "]":
            depth = max(depth - 1, 0)
        token.bracket = depth
        if token.text == "[":
            depth += 1
    return tokens


def match_close(tokens, index):
    depth = 0
    for j in range(index, len(tokens)):
        if tokens[j].text in OPEN:
            depth += 1
        elif tokens[j].text in CLOSE:
            depth -= 1
            if depth == 0:
                return j
    return None


def literal_value(text):
    """Value, size prefix, base letter and digit count of an integer literal."""
    text = text.replace("_", "")
    if re.fullmatch(r"\d+", text):
        return int(text), "", "", len(text), False
    match = re.fullmatch(r"(\d*)'([sS]?)([bBoOdDhH])([0-9a-fA-F]+)", text)
    if not match:
        return None
    size, signed, base, digits = match.groups()
    radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
    try:
        value = int(digits, radix)
    except ValueError:
        return None
    return value, size + "'" + signed, base, len(digits), digits.isupper()


def format_literal(value, prefix, base, width, upper):
    if not base:
        return str(value)
    radix_format = {"b": "b", "o": "o", "d": "d", "h": "X" if upper else "x"}[base.lower()]
    digits = format(value, radix_format)
    if base.lower() != "d":
        digits = digits.zfill(width)
    return prefix + base + digits


class Line:
    """One source line split into the parts that operators may touch."""

    def __init__(self, code, continuation=False, depth=0):
        self.code = code
        self.tokens = tokenize(code)
        self.regions = []  # token index ranges open to mutation
        self.assign = None  # index of the assignment operator
        self.rhs = None  # token index range of the assigned value
        self.lhs = None  # assigned signal name
        self.lhs_indexed = False
        self.fill_ok = True  # cleared where the target takes no '0 (enum, whole unpacked array)
        self.has_if = False
        self.open_if = False  # an if condition continues on the next line
        self._split(continuation, depth)

    def _split(self, continuation, depth):
        tokens = self.tokens
        if continuation:
            # An open parenthesis from the line above closes here, and what follows is not touched.
            end = len(tokens)
            carried = depth > 0
            for j, token in enumerate(tokens):
                if token.text in OPEN:
                    depth += 1
                elif token.text in CLOSE:
                    depth -= 1
                    if carried and depth == 0:
                        end = j
                        break
            self.regions.append((0, end))
            return
        i = 0

        # CASE LABEL
        for j, token in enumerate(tokens):
            if token.text in ("?", "=", "<=", "(", "if"):
                break
            if token.text == ":" and token.bracket == 0:
                self.regions.append((0, j))
                i = j + 1
                break

        # PROCESS, LOOP AND CONDITION PREFIXES
        while i < len(tokens):
            word = tokens[i].text
            if word in ("end", "else", "unique", "priority", "unique0", "begin"):
                i += 1
            elif word in ("case", "casez", "casex", "initial", "final"):
                return
            elif word in ("always", "always_ff", "always_comb", "always_latch") or word == "@":
                i += 1
                if i < len(tokens) and tokens[i].text == "@":
                    i += 1
                if i < len(tokens) and tokens[i].text == "(":
                    close = match_close(tokens, i)
                    if close is None:
                        return
                    i = close + 1
                elif i < len(tokens) and tokens[i].text == "*":
                    i += 1
            elif word in ("for", "foreach", "while", "repeat") and i + 1 < len(tokens) and tokens[i + 1].text == "(":
                close = match_close(tokens, i + 1)
                if close is None:
                    return
                i = close + 1
            elif word == "if" and i + 1 < len(tokens) and tokens[i + 1].text == "(":
                self.has_if = True
                close = match_close(tokens, i + 1)
                if close is None:
                    self.open_if = True
                    self.regions.append((i + 2, len(tokens)))
                    return
                self.regions.append((i + 2, close))
                i = close + 1
            else:
                break
        if i < len(tokens) and tokens[i].text == "assign":
            i += 1
        if i >= len(tokens) or tokens[i].kind != "ident" or tokens[i].text in ("return", "begin", "end"):
            if i < len(tokens) and tokens[i].text == "return":
                self.regions.append((i + 1, len(tokens)))
            return

        # ASSIGNMENT
        depth = 0
        for j in range(i, len(tokens)):
            text = tokens[j].text
            if text in OPEN:
                depth += 1
            elif text in CLOSE:
                depth -= 1
            elif depth == 0 and text in ASSIGN_OPS:
                self.assign = j
                break
        if self.assign is None:
            return
        names = [t.text for t in tokens[i:self.assign] if t.kind == "ident" and t.bracket == 0]
        self.lhs = names[-1] if names else None
        self.lhs_indexed = any(t.text == "[" for t in tokens[i:self.assign])
        end = None
        depth = 0
        for j in range(self.assign + 1, len(tokens)):
            text = tokens[j].text
            if text in OPEN:
                depth += 1
            elif text in CLOSE:
                depth -= 1
            elif depth == 0 and text == ";":
                end = j
                break
        self.regions.append((self.assign + 1, end if end is not None else len(tokens)))
        if end is not None and end > self.assign + 1:
            self.rhs = (self.assign + 1, end)

    def indices(self):
        for first, last in self.regions:
            yield from range(first, last)

    def edit(self, edits):
        text = self.code
        for start, end, new in sorted(edits, reverse=True):
            text = text[:start] + new + text[end:]
        return text


# OPERATORS
# Each takes a Line and returns the mutated code, or None where it does not apply.

FLIP = {"<": "<=", "<=": "<", ">": ">=", ">=": ">", "==": "!=", "!=": "=="}
SWAP = {"&&": "||", "||": "&&", "&": "|", "|": "&"}


def relational_flip(line):
    for i in line.indices():
        token = line.tokens[i]
        if token.text in FLIP:
            return line.edit([(token.start, token.end, FLIP[token.text])])
    return None


def logic_swap(line):
    for i in line.indices():
        token = line.tokens[i]
        if token.text in SWAP:
            return line.edit([(token.start, token.end, SWAP[token.text])])
    return None


def invert_condition(line):
    tokens = line.tokens
    for i, token in enumerate(tokens[:-1]):
        if token.text == "if" and tokens[i + 1].text == "(":
            close = match_close(tokens, i + 1)
            if close is None:
                return None
            return line.edit([(tokens[i + 1].end, tokens[i + 1].end, "!("), (tokens[close].start, tokens[close].start, ")")])
    return None


def _integer_literal(line, i):
    token = line.tokens[i]
    if token.kind != "number" or token.bracket > 0:
        return None
    following = line.tokens[i + 1].text if i + 1 < len(line.tokens) else ""
    if following in ("'", "{"):
        return None  # cast size or replication count
    depth = 0
    for j in range(i - 1, -1, -1):
        text = line.tokens[j].text
        depth += (text in CLOSE) - (text in OPEN)
        if depth < 0:
            close = match_close(line.tokens, j)
            if close is not None and close + 1 < len(line.tokens) and line.tokens[close + 1].text in ("'", "{"):
                return None  # inside a parenthesized cast size or replication count
            depth = 0
    return literal_value(token.text)


def constant_off_by_one(line):
    for i in line.indices():
        literal = _integer_literal(line, i)
        if literal is None:
            continue
        value = literal[0]
        token = line.tokens[i]
        return line.edit([(token.start, token.end, format_literal(1 if value == 0 else value - 1, *literal[1:]))])
    return None


def stuck_value(line):
    if line.rhs is None or not line.fill_ok:
        return None
    first, last = line.rhs
    rhs = line.code[line.tokens[first].start:line.tokens[last - 1].end]
    literal = literal_value(rhs) if re.fullmatch(r"[\w']+", rhs) else None
    zero = rhs == "'0" or (literal is not None and literal[0] == 0)
    return line.edit([(line.tokens[first].start, line.tokens[last - 1].end, "'1" if zero else "'0")])


def drop_increment(line):
    indices = list(line.indices())
    for i in indices:
        token = line.tokens[i]
        if token.text != "+" or token.bracket > 0 or i + 1 not in indices or i == 0:
            continue
        literal = _integer_literal(line, i + 1)
        if literal is not None and literal[0] == 1:
            before = line.tokens[i - 1]
            return line.edit([(before.end, line.tokens[i + 1].end, "")])
    return None


def plus_minus_swap(line):
    for i in line.indices():
        token = line.tokens[i]
        if token.text in ("+", "-") and token.bracket == 0:
            return line.edit([(token.start, token.end, "-" if token.text == "+" else "+")])
    return None


OPERATORS = [
    ("relational", relational_flip),
    ("logic", logic_swap),
    ("invert", invert_condition),
    ("constant", constant_off_by_one),
    ("stuck", stuck_value),
    ("increment", drop_increment),
    ("plusminus", plus_minus_swap),
]


def pick(line, row):
    """First operator that changes the line, starting at the row's place in the list."""
    count = len(OPERATORS)
    for k in range(count):
        name, operator = OPERATORS[(row - 1 + k) % count]
        new = operator(line)
        if new is not None and new != line.code:
            return name, new
    return None
