# Tools of the flow that must be on PATH
for tool in poppy gatesyn; do
  command -v "$tool" > /dev/null || { echo "missing tool: $tool"; exit 1; }
done
