# IDENTITY COPY
TESTS += identity_copy@1
