# ============================================================================
# apply.py : replace the first match on one line of a file
# ============================================================================
import sys

path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
text = open(path).read().split('\n')
if old not in text[line - 1]:
    sys.exit(1)

# A row whose line has moved must fail rather than fault a neighbour
if len(sys.argv) > 5 and text[line - 1].strip() != sys.argv[5].strip():
    sys.exit(1)
text[line - 1] = text[line - 1].replace(old, new, 1)
open(path, 'w').write('\n'.join(text))
