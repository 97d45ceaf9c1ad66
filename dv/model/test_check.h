#ifndef TEST_CHECK_H
#define TEST_CHECK_H

#include <stdio.h>

/* counters of the one C test program that includes this header */
static int failures;
static int checks;

#define CHECK(cond, ...)                           \
  do {                                             \
    checks++;                                      \
    if (!(cond)) {                                 \
      failures++;                                  \
      printf("FAIL %s:%d: ", __FILE__, __LINE__);  \
      printf(__VA_ARGS__);                         \
      printf("\n");                                \
    }                                              \
  } while (0)

#endif
