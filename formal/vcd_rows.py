"""Print chosen signals of a counterexample trace, one line per step."""
import sys

path = sys.argv[1]
wanted = set(sys.argv[2:])
names = {}
scope = []
current = {}
rows = []
time = None
for line in open(path):
    line = line.strip()
    if line.startswith("$scope"):
        scope.append(line.split()[2])
    elif line.startswith("$upscope"):
        scope.pop()
    elif line.startswith("$var"):
        parts = line.split()
        full = ".".join(scope[1:] + [parts[4]])
        if full in wanted:
            names.setdefault(parts[3], []).append(full)
    elif line.startswith("#"):
        if time is not None:
            rows.append((time, dict(current)))
        time = int(line[1:])
    elif line.startswith("b"):
        value, ident = line[1:].split()
        for name in names.get(ident, []):
            current[name] = value
    elif line and line[0] in "01xz":
        for name in names.get(line[1:], []):
            current[name] = line[0]
rows.append((time, dict(current)))
seen = None
for time, values in rows:
    text = " ".join(f"{name}={values.get(name, '?')}" for name in sys.argv[2:])
    if text != seen:
        print(time // 10, text)
        seen = text
