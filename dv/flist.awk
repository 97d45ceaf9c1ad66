# Prints the words of a file list, one a line, with nested lists read in
# place and comments dropped. With mode=c only the C sources are printed,
# otherwise everything else. Paths inside a -F list count from its folder.

function folder(path) {
  if (path !~ /\//) {
    return ""
  }
  sub(/\/[^\/]*$/, "", path)
  return path "/"
}

function emit(word) {
  if (word ~ /\.c$/) {
    if (mode == "c") {
      print word
    }
  } else if (mode != "c") {
    print word
  }
}

function read_list(path, base,    line, count, words, i, word, status, nested) {
  if (path in reading) {
    printf "%s: file list includes itself\n", path > "/dev/stderr"
    failed = 1
    return
  }
  reading[path] = 1
  while ((status = (getline line < path)) > 0) {
    sub(/\/\/.*/, "", line)
    if (line ~ /^[ \t]*#/) {
      continue
    }
    count = split(line, words)
    for (i = 1; i <= count; i++) {
      word = words[i]
      if (word == "-f" || word == "-F") {
        nested = words[++i]
        if (base != "" && nested !~ /^\//) {
          nested = base nested
        }
        read_list(nested, word == "-F" ? folder(nested) : "")
      } else if (base != "" && word ~ /^\+incdir\+/ && word !~ /^\+incdir\+\//) {
        emit("+incdir+" base substr(word, 9))
      } else if (base != "" && word !~ /^[-+\/]/) {
        emit(base word)
      } else {
        emit(word)
      }
    }
  }
  if (status < 0) {
    printf "%s: file list not found\n", path > "/dev/stderr"
    failed = 1
  }
  close(path)
  delete reading[path]
}

BEGIN {
  for (i = 1; i < ARGC; i++) {
    read_list(ARGV[i], "")
  }
  exit failed
}
