# Prints the body of one section of the known-issues list: awk -v section=TITLE -f this file.
# A title is a line followed by a row of dashes, and its section runs to the next title.
{
  line[NR] = $0
}
END {
  inside = 0
  for (i = 1; i <= NR; i++) {
    if (i < NR && line[i + 1] ~ /^-{3,}$/ && line[i] != "") {
      inside = (line[i] == section)
      i++
      continue
    }
    if (inside) {
      print line[i]
    }
  }
}
