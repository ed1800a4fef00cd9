import re
import sys

path, hint, text, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4], sys.argv[5]
body = open(path).read().split("\n")

# Other edits move lines, so the row's text finds its line. Where the text
# occurs more than once, the occurrence nearest the recorded line is taken.
found = [number for number, line in enumerate(body, 1) if line.strip() == text.strip()]
if not found:
    print(f"{path}: no line reads '{text.strip()}'", file=sys.stderr)
    sys.exit(1)
number = min(found, key=lambda candidate: abs(candidate - hint))

# The operator is replaced right of the first assignment only
source = body[number - 1]
match = re.search(r"<=|(?<![=!<>])=(?!=)", source)
start = match.end() if match else 0
position = source.find(old, start)
if position < 0:
    print(f"{path}:{number}: '{old}' not found right of the assignment", file=sys.stderr)
    sys.exit(1)
body[number - 1] = source[:position] + new + source[position + len(old):]
open(path, "w").write("\n".join(body))
print(number)
