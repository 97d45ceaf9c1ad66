-Wextra
-Wpedantic
-Werror
--error-limit 0

// A width cast that changes nothing at one build's parameters is needed at
// another's, so casts are not judged.
-Wno-useless-cast
