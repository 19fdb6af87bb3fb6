# ============================================================================
# leaf_checks.awk : the checks under some targets, from make's database
# ============================================================================
# Usage: make -pq GOAL | awk -f leaf_checks.awk -v goals='NAME...'
# Prints each check that the named targets stand for, once. A target with
# prerequisites and no recipe stands for its prerequisites (order-only ones
# left out); any other name, a rule with a recipe or a name that only a
# pattern rule makes, is a check.

/^# Files$/                  { files = 1; next }
/^# files hash-table stats/  { files = 0; next }

files && /^[^#\t ][^:]*::?( |$)/ {
  target = $0
  sub(/::?( .*)?$/, "", target)
  rest = $0
  sub(/^[^:]*::?/, "", rest)
  sub(/\|.*/, "", rest)
  prereqs[target] = rest
  next
}

files && /^#  recipe to execute/ { recipe[target] = 1 }

function walk(name,    n, i, p) {
  if (name in seen) return
  seen[name] = 1
  if ((name in recipe) || !(name in prereqs) || prereqs[name] ~ /^ *$/) {
    print name
    return
  }
  n = split(prereqs[name], p, " ")
  for (i = 1; i <= n; i++) walk(p[i])
}

END {
  n = split(goals, g, " ")
  for (i = 1; i <= n; i++) walk(g[i])
}
