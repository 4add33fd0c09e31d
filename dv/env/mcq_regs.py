"""Register map read from the software header sw/mcq_regs.h."""

import os
import re

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
HEADER_PATH = os.path.join(ROOT, "sw", "mcq_regs.h")
PREFIX = "MCQ_"

INT_BITS = 32
INT_MAX = (1 << (INT_BITS - 1)) - 1
UINT_MASK = (1 << INT_BITS) - 1

_DEFINE = re.compile(r"#\s*define\s+([A-Za-z_]\w*)(\(([^)]*)\))?(.*)$")
_TOKEN = re.compile(r"\s*(?:(0[xX][0-9A-Fa-f]+|\d+)([uUlL]*)|([A-Za-z_]\w*)"
                    r"|(<<|>>|<=|>=|==|!=|&&|\|\||[-+*/%&|^~!<>?:(),]))")


class HeaderError(LookupError):
    pass


class Value:
    """A C integer constant: its value and whether it is unsigned int."""

    def __init__(self, number, unsigned):
        if unsigned:
            number &= UINT_MASK
        elif not -INT_MAX - 1 <= number <= INT_MAX:
            raise HeaderError(f"signed int overflow ({number})")
        self.number = number
        self.unsigned = unsigned


def _literal(digits, suffix):
    if suffix not in ("", "u", "U"):
        raise HeaderError(f"literal suffix {suffix!r} not supported")
    try:
        number = int(digits, 16 if digits[:2] in ("0x", "0X") else 8 if digits[0] == "0" else 10)
    except ValueError:
        raise HeaderError(f"cannot read literal {digits}") from None
    if number > UINT_MASK:
        raise HeaderError(f"literal {digits} does not fit 32 bits")
    # A hex or octal literal too large for int is unsigned int, a decimal one is long
    if not suffix and number > INT_MAX and digits.isdigit() and not digits.startswith("0"):
        raise HeaderError(f"decimal literal {digits} needs a long")
    return ("number", Value(number, bool(suffix) or number > INT_MAX))


def tokenize(text):
    tokens = []
    position = 0
    text = text.rstrip()
    while position < len(text):
        match = _TOKEN.match(text, position)
        if not match:
            raise HeaderError(f"cannot read {text[position:].strip()!r}")
        position = match.end()
        if match.group(1):
            tokens.append(_literal(match.group(1), match.group(2)))
        elif match.group(3):
            tokens.append(("name", match.group(3)))
        else:
            tokens.append(("op", match.group(4)))
    return tokens


def _strip_comments(text):
    # Keep the line breaks of a block comment, so line numbers stay right
    text = re.sub(r"/\*.*?\*/", lambda match: " " + "\n" * match.group(0).count("\n"), text,
                  flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def _logical_lines(text):
    """Lines joined at a trailing backslash, each with the number of its first line."""
    lines = text.split("\n")
    index = 0
    while index < len(lines):
        number = index + 1
        line = lines[index]
        while line.rstrip().endswith("\\") and index + 1 < len(lines):
            index += 1
            line = line.rstrip()[:-1] + " " + lines[index]
        yield number, line
        index += 1


class Macro:

    def __init__(self, name, params, body, line):
        self.name = name
        self.params = params
        self.body = body
        self.line = line
        self.error = None
        self.tokens = None
        try:
            self.tokens = tokenize(body)
        except HeaderError as failure:
            self.error = str(failure)


class Header:
    """Macros of a C header, evaluated as C integer constant expressions."""

    def __init__(self, path=HEADER_PATH):
        self.path = path
        self.macros = {}
        with open(path, encoding="ascii") as handle:
            text = _strip_comments(handle.read())
        for number, line in _logical_lines(text):
            line = line.strip()
            if not line.startswith("#"):
                continue
            match = _DEFINE.match(line)
            if not match:
                continue
            params = None
            if match.group(2) is not None:
                params = [param.strip() for param in match.group(3).split(",") if param.strip()]
            name = match.group(1)
            macro = Macro(name, params, match.group(4), number)
            if name in self.macros:
                macro.error = f"defined again after line {self.macros[name].line}"
            self.macros[name] = macro

    # Look up names without the MCQ_ prefix, as the RTL include file does
    def __getattr__(self, name):
        if name.startswith("_"):
            raise AttributeError(name)
        return self[name]

    def __getitem__(self, name):
        macro = self.macros.get(PREFIX + name)
        if macro is None:
            raise HeaderError(f"{PREFIX}{name} is not defined in {self.path}")
        if macro.params is None:
            return self.evaluate([("name", macro.name)], macro.name)

        def call(*args):
            if len(args) != len(macro.params):
                raise HeaderError(f"{macro.name} takes {len(macro.params)} arguments")
            tokens = [("name", macro.name), ("op", "(")]
            for index, arg in enumerate(args):
                if index:
                    tokens.append(("op", ","))
                tokens += tokenize(str(int(arg)))
            tokens.append(("op", ")"))
            return self.evaluate(tokens, f"{macro.name}({', '.join(str(arg) for arg in args)})")

        call.__name__ = macro.name
        return call

    def __contains__(self, name):
        return PREFIX + name in self.macros

    def evaluate(self, tokens, what):
        try:
            expanded = self.expand(tokens, frozenset())
            value = _Parser(expanded).parse()
        except HeaderError as failure:
            raise HeaderError(f"{what} in {self.path}: {failure}") from None
        return value.number

    # Expand macros as the C preprocessor does, arguments first, then rescan
    def expand(self, tokens, active):
        result = []
        index = 0
        while index < len(tokens):
            kind, text = tokens[index]
            macro = self.macros.get(text) if kind == "name" else None
            if macro is None or text in active:
                result.append(tokens[index])
                index += 1
                continue
            if macro.error:
                raise HeaderError(f"{macro.name} (line {macro.line}) cannot be read: {macro.error}")
            if macro.params is None:
                result += self.expand(macro.tokens, active | {text})
                index += 1
                continue
            if index + 1 >= len(tokens) or tokens[index + 1] != ("op", "("):
                raise HeaderError(f"{macro.name} used without its arguments")
            args, index = _arguments(tokens, index + 2)
            if args == [[]] and not macro.params:
                args = []
            if len(args) != len(macro.params):
                raise HeaderError(f"{macro.name} takes {len(macro.params)} arguments, "
                                  f"got {len(args)}")
            bound = {param: self.expand(arg, active) for param, arg in zip(macro.params, args)}
            body = []
            for token in macro.tokens:
                body += bound.get(token[1], [token]) if token[0] == "name" else [token]
            result += self.expand(body, active | {text})
        return result


def _arguments(tokens, index):
    args = [[]]
    depth = 0
    while index < len(tokens):
        token = tokens[index]
        index += 1
        if token == ("op", "("):
            depth += 1
        elif token == ("op", ")"):
            if depth == 0:
                return args, index
            depth -= 1
        elif token == ("op", ",") and depth == 0:
            args.append([])
            continue
        args[-1].append(token)
    raise HeaderError("unbalanced parentheses in a macro call")


_BINARY = {
    "||": 1, "&&": 2, "|": 3, "^": 4, "&": 5, "==": 6, "!=": 6, "<": 7, ">": 7, "<=": 7,
    ">=": 7, "<<": 8, ">>": 8, "+": 9, "-": 9, "*": 10, "/": 10, "%": 10,
}


def _truth(number):
    return Value(int(number), False)


def _binary(op, left, right):
    if op == "&&":
        return _truth(left.number != 0 and right.number != 0)
    if op == "||":
        return _truth(left.number != 0 or right.number != 0)

    # Shifts keep the type of the left operand and reject counts C leaves undefined
    if op in ("<<", ">>"):
        if not 0 <= right.number < INT_BITS:
            raise HeaderError(f"shift by {right.number}")
        if op == ">>":
            return Value(left.number >> right.number, left.unsigned)
        if not left.unsigned and left.number < 0:
            raise HeaderError("left shift of a negative value")
        return Value(left.number << right.number, left.unsigned)

    # Usual arithmetic conversions, both operands int or unsigned int
    unsigned = left.unsigned or right.unsigned
    a = left.number & UINT_MASK if unsigned else left.number
    b = right.number & UINT_MASK if unsigned else right.number
    if op in ("/", "%"):
        if b == 0:
            raise HeaderError("division by zero")
        quotient = abs(a) // abs(b) * (1 if (a < 0) == (b < 0) else -1)
        return Value(quotient if op == "/" else a - quotient * b, unsigned)
    comparisons = {"==": a == b, "!=": a != b, "<": a < b, ">": a > b, "<=": a <= b,
                   ">=": a >= b}
    if op in comparisons:
        return _truth(comparisons[op])
    arithmetic = {"+": a + b, "-": a - b, "*": a * b, "&": a & b, "|": a | b, "^": a ^ b}
    return Value(arithmetic[op], unsigned)


class _Parser:
    """Precedence climbing over the C integer operators, ternary included."""

    def __init__(self, tokens):
        self.tokens = tokens
        self.index = 0
        self.dead = 0

    def parse(self):
        if not self.tokens:
            raise HeaderError("empty expression")
        value = self.conditional()
        if self.index != len(self.tokens):
            raise HeaderError(f"unexpected {self.tokens[self.index][1]!r}")
        return value

    def peek(self):
        return self.tokens[self.index] if self.index < len(self.tokens) else (None, None)

    def take(self, text):
        if self.peek() != ("op", text):
            raise HeaderError(f"expected {text!r}")
        self.index += 1

    def conditional(self):
        condition = self.binary(1)
        if self.peek() != ("op", "?"):
            return condition
        self.index += 1
        taken = condition.number != 0
        first = self.branch(taken, self.conditional)
        self.take(":")
        second = self.branch(not taken, self.conditional)
        unsigned = first.unsigned or second.unsigned
        return Value((first if taken else second).number, unsigned)

    # Parse an operand C does not evaluate, so a fault in it is no error
    def branch(self, live, parse, *args):
        if live:
            return parse(*args)
        self.dead += 1
        try:
            return parse(*args)
        finally:
            self.dead -= 1

    def combine(self, op, left, right):
        try:
            return _binary(op, left, right)
        except HeaderError:
            if self.dead:
                return Value(0, left.unsigned or right.unsigned)
            raise

    def binary(self, level):
        left = self.unary()
        while True:
            kind, text = self.peek()
            if kind != "op" or _BINARY.get(text, 0) < level:
                return left
            self.index += 1
            live = not (text == "&&" and not left.number or text == "||" and left.number)
            right = self.branch(live, self.binary, _BINARY[text] + 1)
            left = self.combine(text, left, right)

    def unary(self):
        kind, text = self.peek()
        if kind == "op" and text in ("-", "+", "~", "!"):
            self.index += 1
            operand = self.unary()
            if text == "-":
                return self.negate(operand)
            if text == "+":
                return operand
            if text == "~":
                return Value(~operand.number, operand.unsigned)
            return _truth(operand.number == 0)
        return self.primary()

    def negate(self, operand):
        try:
            return Value(-operand.number, operand.unsigned)
        except HeaderError:
            if self.dead:
                return Value(0, False)
            raise

    def primary(self):
        kind, text = self.peek()
        self.index += 1
        if kind == "number":
            return text
        if kind == "op" and text == "(":
            value = self.conditional()
            self.take(")")
            return value
        if kind == "name":
            raise HeaderError(f"{text} is not defined")
        raise HeaderError(f"unexpected {text!r}" if text else "expression ends early")


def bit_index(mask):
    """Position of the one bit set in mask."""
    if mask <= 0 or mask & (mask - 1):
        raise HeaderError(f"{mask:#x} is not a single bit")
    return mask.bit_length() - 1


def width(mask):
    """Width of a contiguous field mask."""
    shifted = mask >> bit_index(mask & -mask)
    if shifted & (shifted + 1):
        raise HeaderError(f"{mask:#x} is not a contiguous field")
    return shifted.bit_length()


# Names of the congestion marking registers as the register table gives them,
# used only where the header does not define them yet
SPECIFIED = {
    "MCQ_REG_COL_MARK_BASE": (None, "0x300u"),
    "MCQ_REG_COL_MARK_STRIDE": (None, "4u"),
    "MCQ_REG_COL_MARK": (["col"], "(MCQ_REG_COL_MARK_BASE + MCQ_REG_COL_MARK_STRIDE * (col))"),
    "MCQ_REG_STAT_OUT_CONGESTED_OFFSET": (None, "0x0C8u"),
    "MCQ_COL_MARK_ENABLE": (None, "(1u << 31)"),
    "MCQ_COL_MARK_THR_W": (None, "5u"),
    "MCQ_COL_MARK_THR_SHIFT": (["cls"], "(8u * (cls))"),
    "MCQ_COL_MARK_THR_MASK": (["cls"], "(0x1Fu << (8u * (cls)))"),
    "MCQ_COL_MARK_RESET": (None, "0x00000000u"),
}


def add_specified(header, specified=SPECIFIED):
    """Define the names that the header lacks, and list them in header.specified."""
    header.specified = []
    for name, (params, body) in specified.items():
        if name not in header.macros:
            header.macros[name] = Macro(name, params, body, 0)
            header.specified.append(name[len(PREFIX):])
    return header


regs = add_specified(Header())
