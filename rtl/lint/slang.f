--error-limit 100
