# Options of slang for every shipped build
-Werror
--error-limit 0
