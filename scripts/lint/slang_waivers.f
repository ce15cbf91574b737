// slang options for make lint. Each -Wno- line needs a reason above it.
--error-limit=50
