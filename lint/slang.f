-Wextra
-Wpedantic
-Werror
--error-limit 0
