"""Replaces one operator on one line, right of the line's first assignment."""
import re
import sys

path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
text = open(path).read().split('\n')
src = text[line - 1]
match = re.search(r'<=|(?<![=!<>])=(?!=)', src)
start = match.end() if match else 0
pos = src.find(old, start)
if pos < 0:
    sys.exit(1)
text[line - 1] = src[:pos] + new + src[pos + len(old):]
open(path, 'w').write('\n'.join(text))
