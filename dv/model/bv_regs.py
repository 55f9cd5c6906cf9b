import re
from pathlib import Path
from types import SimpleNamespace

INCLUDE_DIR = Path(__file__).resolve().parents[2] / "rtl" / "include"

_LOCALPARAM = re.compile(r"localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
_TOKEN = re.compile(
    r"\s*(?:"
    r"(?P<sized>\d*'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ]+)"
    r"|(?P<number>\d[\d_]*)"
    r"|(?P<name>\$?[A-Za-z_]\w*)"
    r"|(?P<op><<|>>|<=|>=|==|!=|&&|\|\||[-+*/%()?:<>&|^~!])"
    r")"
)
_BASES = {"b": 2, "o": 8, "d": 10, "h": 16}


def _clog2(value):
    return max(value - 1, 0).bit_length()


def _tokenize(text):
    tokens = []
    position = 0
    text = text.strip()
    while position < len(text):
        match = _TOKEN.match(text, position)
        if not match or match.end() == position:
            raise ValueError(f"cannot parse {text!r} at {position}")
        position = match.end()
        if match.group("sized"):
            literal = match.group("sized")
            width, rest = literal.split("'")
            rest = rest.lstrip("sS")
            value = int(rest[1:].replace("_", ""), _BASES[rest[0].lower()])
            if width:
                value &= (1 << int(width)) - 1
            tokens.append(("num", value))
        elif match.group("number"):
            tokens.append(("num", int(match.group("number").replace("_", ""))))
        elif match.group("name"):
            tokens.append(("name", match.group("name")))
        else:
            tokens.append(("op", match.group("op")))
    return tokens


class _Parser:
    # precedence climbing over the few operators the include files use
    _BINARY = [
        ("||",), ("&&",), ("|",), ("^",), ("&",), ("==", "!="),
        ("<", "<=", ">", ">="), ("<<", ">>"), ("+", "-"), ("*", "/", "%"),
    ]

    def __init__(self, tokens, scope):
        self.tokens = tokens
        self.position = 0
        self.scope = scope

    def peek(self):
        return self.tokens[self.position] if self.position < len(self.tokens) else (None, None)

    def take(self, expected=None):
        token = self.peek()
        if expected is not None and token != ("op", expected):
            raise ValueError(f"expected {expected!r}, found {token!r}")
        self.position += 1
        return token

    def parse(self):
        value = self.ternary()
        if self.position != len(self.tokens):
            raise ValueError(f"trailing tokens {self.tokens[self.position:]}")
        return value

    def ternary(self):
        condition = self.binary(0)
        if self.peek() == ("op", "?"):
            self.take("?")
            if_true = self.ternary()
            self.take(":")
            if_false = self.ternary()
            return if_true if condition else if_false
        return condition

    def binary(self, level):
        if level == len(self._BINARY):
            return self.unary()
        value = self.binary(level + 1)
        while self.peek()[0] == "op" and self.peek()[1] in self._BINARY[level]:
            operator = self.take()[1]
            right = self.binary(level + 1)
            value = _apply(operator, value, right)
        return value

    def unary(self):
        kind, text = self.peek()
        if kind == "op" and text in ("-", "+", "!", "~"):
            self.take()
            value = self.unary()
            return {"-": -value, "+": value, "!": int(not value), "~": ~value}[text]
        if kind == "op" and text == "(":
            self.take("(")
            value = self.ternary()
            self.take(")")
            return value
        if kind == "num":
            self.take()
            return text
        if kind == "name":
            self.take()
            if text == "$clog2":
                self.take("(")
                value = self.ternary()
                self.take(")")
                return _clog2(value)
            if text not in self.scope:
                raise KeyError(f"unknown name {text}")
            return self.scope[text]
        raise ValueError(f"unexpected token {(kind, text)!r}")


def _apply(operator, left, right):
    if operator == "/":
        return left // right
    table = {
        "||": lambda: int(bool(left) or bool(right)),
        "&&": lambda: int(bool(left) and bool(right)),
        "|": lambda: left | right, "^": lambda: left ^ right, "&": lambda: left & right,
        "==": lambda: int(left == right), "!=": lambda: int(left != right),
        "<": lambda: int(left < right), "<=": lambda: int(left <= right),
        ">": lambda: int(left > right), ">=": lambda: int(left >= right),
        "<<": lambda: left << right, ">>": lambda: left >> right,
        "+": lambda: left + right, "-": lambda: left - right,
        "*": lambda: left * right, "%": lambda: left % right,
    }
    return table[operator]()


def evaluate(expression, scope):
    return _Parser(_tokenize(expression), scope).parse()


def parse_file(path, scope=None):
    scope = dict(scope or {})
    text = Path(path).read_text()
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    text = re.sub(r"//[^\n]*", "", text)
    names = []
    for match in _LOCALPARAM.finditer(text):
        name, expression = match.group(1), match.group(2)
        scope[name] = evaluate(expression, scope)
        names.append(name)
    return {name: scope[name] for name in names}


DEFS = parse_file(INCLUDE_DIR / "bv_defs.vh")
globals().update(DEFS)


def build(num_ports=4, num_prios=8, num_cells=16384):
    """Constants of one build: bv_defs.vh plus bv_widths.vh for these parameters."""
    scope = dict(DEFS, NUM_PORTS=num_ports, NUM_PRIOS=num_prios, NUM_CELLS=num_cells)
    widths = parse_file(INCLUDE_DIR / "bv_widths.vh", scope)
    return SimpleNamespace(**scope, **widths)
