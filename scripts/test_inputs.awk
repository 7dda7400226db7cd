# reads make's database (make -pq) and writes the prerequisites of the wanted run targets to
# inputs, and "large test" lines to order, large being 1 for a 384-lane build
BEGIN {
  count = split(tests, list, " ")
  for (i = 1; i <= count; i++) wanted["run-" list[i]] = list[i]
  count = split(shared, list, " ")
  for (i = 1; i <= count; i++) skipped[list[i]] = 1
}

/^run-[^ :]+:/ {
  name = substr($1, 1, length($1) - 1)
  if (!(name in wanted) || (name in seen)) next
  seen[name] = 1
  large = 0
  for (i = 2; i <= NF; i++) {
    if ($i == "|" || ($i in skipped)) continue
    print $i > inputs
    if ($i ~ /384/) large = 1
  }
  print large, wanted[name] > order
}
